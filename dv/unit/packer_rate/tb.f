+incdir+dv/unit/common
+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_slot_deadline.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
rtl/common/hsl_fifo.sv
rtl/common/hsl_ram_sp.sv
rtl/back/hsl_packer.sv
dv/tb/hsl_tb_random_pkg.sv
dv/unit/packer_rate/tb.sv
