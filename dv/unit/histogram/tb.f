+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/front/hsl_histogram.sv
rtl/front/hsl_histogram_ctrl.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/histogram/tb.sv
