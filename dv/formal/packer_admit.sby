# Packer admission count, 8-stub buffer, unbounded (abc pdr)
#
# The SECDED decoder flags of the buffer are cut to free values, so any
# pattern of single and double errors read from the buffer is covered.
# Assumption: at most 15 stubs are taken per crossing, which keeps the
# trailer counts far from saturation.
#
# The slot view is a free input, so crossing starts come in any cycle with any
# index and any frame can be cut, also ahead of the times that the specified
# start spacing allows.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I common hsl_pkg.sv hsl_tmr_reg.sv hsl_slot_deadline.sv hsl_secded_enc.sv hsl_secded_dec.sv hsl_fifo.sv hsl_ram_sp.sv hsl_packer.sv packer_count_formal.sv --unroll-limit=200000 --top packer_count_formal -G BufferStubs=8 -G MaxStubs=15 -G Checks=1
prep -top packer_count_formal
cutpoint w:*u_dec.single_o w:*u_dec.double_o
opt_clean

[files]
common/hsl_assert.svh rtl/common/hsl_assert.svh
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_slot_deadline.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
rtl/common/hsl_fifo.sv
rtl/common/hsl_ram_sp.sv
rtl/back/hsl_packer.sv
dv/formal/packer_count_formal.sv
