+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/front/hsl_crossing_ctrl.sv
dv/unit/front_crossing/tb.sv
