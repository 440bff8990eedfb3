+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/ctrl/hsl_counter_bank.sv
rtl/hsl_top_ctrl.sv
dv/unit/counter_clear_events/tb.sv
