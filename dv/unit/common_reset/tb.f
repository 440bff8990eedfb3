+incdir+dv/unit/common
+incdir+rtl/common
rtl/common/hsl_sync.sv
rtl/common/hsl_reset_sync.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/common_reset/tb.sv
