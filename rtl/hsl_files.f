+incdir+rtl/common
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_sync.sv
rtl/common/hsl_reset_sync.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
rtl/common/hsl_crc16.sv
rtl/common/hsl_fifo.sv
rtl/common/hsl_ram_sp.sv
rtl/common/hsl_ram_sp_macro.sv
rtl/common/hsl_ram_sp_tile.sv
rtl/hsl_top.sv
