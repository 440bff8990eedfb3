+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/back/hsl_raw_sender.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/raw_sender/tb.sv
