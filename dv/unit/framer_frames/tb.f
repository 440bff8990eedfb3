+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/back/hsl_framer.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/framer_frames/tb.sv
