# Packer conservation of one watched stub, 8-stub buffer, bounded (abc bmc3)
#
# Bounded: every trace of up to 12 cycles from reset is checked, no deeper.
# The unbounded search did not converge within minutes, and a depth of 13
# already takes minutes.
#
# Any stub can be the watched one, so a stub lost, duplicated or moved to
# another crossing shows up as a failure for some watched stub. The packer
# never looks at stub bits, so the watched stub is told apart by its lowest
# bit alone and every other stub taken in has the other value there. The
# buffer SECDED decoder is cut: it may flag a double error on any word and
# otherwise returns the stored data, which the SECDED proofs cover. Undefined
# bits, such as the fill of a part-select that never leaves its range, are
# left free. Assumption: the watched stub is taken in at most once.
#
# The slot view is a free input, so crossing starts come in any cycle with any
# index and any frame can be cut, also ahead of the times that the specified
# start spacing allows.

[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -I common hsl_pkg.sv hsl_tmr_reg.sv hsl_slot_deadline.sv hsl_secded_enc.sv hsl_secded_dec.sv hsl_fifo.sv hsl_ram_sp.sv hsl_packer.sv packer_stub_formal.sv --unroll-limit=200000 --top packer_stub_formal -G BufferStubs=8
prep -top packer_stub_formal
cutpoint w:*u_dec.data_o w:*u_dec.single_o w:*u_dec.double_o
memory_map -formal
techmap
opt -fast
setundef -anyseq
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
dv/formal/packer_stub_formal.sv
