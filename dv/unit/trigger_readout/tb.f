+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
rtl/common/hsl_ram_sp.sv
rtl/common/hsl_reset_stage.sv
rtl/trigger/hsl_trigger_lane.sv
rtl/trigger/hsl_trigger_ctrl.sv
rtl/trigger/hsl_trigger.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/trigger_readout/tb.sv
