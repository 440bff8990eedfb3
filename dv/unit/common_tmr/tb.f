+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/common_tmr/tb.sv
