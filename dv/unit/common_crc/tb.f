+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/common_crc/tb.sv
