+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/front/hsl_automask.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/automask/tb.sv
