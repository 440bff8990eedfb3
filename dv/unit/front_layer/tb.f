+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
rtl/common/hsl_ram_sp.sv
rtl/front/hsl_crossing_ctrl.sv
rtl/front/hsl_intake.sv
rtl/front/hsl_automask.sv
rtl/front/hsl_mask.sv
rtl/front/hsl_time_corr.sv
rtl/front/hsl_hit_stats.sv
rtl/front/hsl_histogram.sv
rtl/front/hsl_front_layer.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/front_layer/tb.sv
