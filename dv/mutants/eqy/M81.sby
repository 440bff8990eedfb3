# M81: the unprocessed bottom count of the end record is written in every
# drain cycle and in every cycle that the record waits, not only in the last
# drain cycle.
#
# prove.sh renames the planted module hsl_correlation_ctrl_gate, and the
# harness runs it beside the original under the end record checker of the
# top-level testbench, whose properties it assumes. k-induction closes at
# depth 8 with the helper assertions of the harness.

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --unroll-limit 100000 -I common hsl_pkg.sv hsl_correlator_pkg.sv hsl_tmr_reg.sv hsl_slot_deadline.sv hsl_fifo.sv hsl_correlation_reads.sv hsl_correlation_ctrl.sv hsl_correlation_ctrl_gate.sv hsl_end_record_check.sv M81_formal.sv --top m81_formal
prep -top m81_formal

[files]
common/hsl_assert.svh gold/rtl/common/hsl_assert.svh
gold/rtl/pkg/hsl_pkg.sv
gold/rtl/back/hsl_correlator_pkg.sv
gold/rtl/common/hsl_tmr_reg.sv
gold/rtl/common/hsl_slot_deadline.sv
gold/rtl/common/hsl_fifo.sv
gold/rtl/back/hsl_correlation_reads.sv
gold/rtl/back/hsl_correlation_ctrl.sv
hsl_correlation_ctrl_gate.sv gate/rtl/back/hsl_correlation_ctrl.sv
dv/tb/hsl_end_record_check.sv
dv/mutants/eqy/M81_formal.sv
