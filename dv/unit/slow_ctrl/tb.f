+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_sync.sv
rtl/common/hsl_reset_sync.sv
rtl/common/hsl_tmr_reg.sv
rtl/ctrl/hsl_i2c_filter.sv
rtl/ctrl/hsl_i2c_target.sv
rtl/ctrl/hsl_regbank.sv
rtl/ctrl/hsl_counter_bank.sv
rtl/ctrl/hsl_slow_ctrl.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/slow_ctrl/tb.sv
