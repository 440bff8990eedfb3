+incdir+dv/unit/common
+incdir+rtl/common
rtl/common/hsl_ram_sp.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/common_ram/ram_bench.sv
dv/unit/common_ram/tb.sv
