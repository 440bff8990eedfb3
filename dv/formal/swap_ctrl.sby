# Swap at a crossing boundary in crossing control, unbounded (abc pdr)

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I common hsl_pkg.sv hsl_tmr_reg.sv hsl_crossing_ctrl.sv swap_ctrl_formal.sv --top swap_ctrl_formal
prep -top swap_ctrl_formal

[files]
common/hsl_assert.svh rtl/common/hsl_assert.svh
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
rtl/front/hsl_crossing_ctrl.sv
dv/formal/swap_ctrl_formal.sv
