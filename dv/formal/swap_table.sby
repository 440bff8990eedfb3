# Swap at a crossing boundary in the acceptance table, unbounded (abc pdr)
#
# The table RAM read data and the SECDED decoder outputs are cut to free
# values, so the proof holds for any table contents and any error pattern.
# The crossing sequence is modelled in the harness with these assumptions:
# crossings start only while running after start-up, a slot is not restarted
# while its crossing is still in the table, a swap while stopped happens only
# with no crossing left in the table, and the correlator offers the candidates
# and end record of the oldest crossing in the table, from two cycles after
# its start. To keep the run within minutes, candidates reach regions 0 and 4
# only, one lane of each copy order. The other lanes still take part in
# scrubbing, shadow writes and readback.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I common hsl_pkg.sv hsl_tmr_reg.sv hsl_secded_enc.sv hsl_secded_dec.sv hsl_fifo.sv hsl_ram_sp.sv hsl_table_lane.sv hsl_table_ctrl.sv hsl_table.sv swap_table_formal.sv --unroll-limit=200000 --top swap_table_formal -G CandRegions=17
prep -top swap_table_formal
cutpoint w:*u_ram.rdata_q w:*u_dec.data_o w:*u_dec.single_o w:*u_dec.double_o
cutpoint w:*u_readback_dec.data_o w:*u_readback_dec.single_o w:*u_readback_dec.double_o
opt_clean

[files]
common/hsl_assert.svh rtl/common/hsl_assert.svh
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/common/hsl_secded_enc.sv
rtl/common/hsl_secded_dec.sv
rtl/common/hsl_fifo.sv
rtl/common/hsl_ram_sp.sv
rtl/back/hsl_table_lane.sv
rtl/back/hsl_table_ctrl.sv
rtl/back/hsl_table.sv
dv/formal/swap_table_formal.sv
