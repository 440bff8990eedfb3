[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I common hsl_pkg.sv hsl_tmr_reg.sv tmr_formal.sv --top tmr_formal
prep -top tmr_formal
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy0_q -port D -portbit 0 -ctrl upset_select 4 1
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy0_q -port D -portbit 1 -ctrl upset_select 4 2
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy0_q -port D -portbit 2 -ctrl upset_select 4 3
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy0_q -port D -portbit 3 -ctrl upset_select 4 4
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy1_q -port D -portbit 0 -ctrl upset_select 4 5
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy1_q -port D -portbit 1 -ctrl upset_select 4 6
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy1_q -port D -portbit 2 -ctrl upset_select 4 7
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy1_q -port D -portbit 3 -ctrl upset_select 4 8
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy2_q -port D -portbit 0 -ctrl upset_select 4 9
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy2_q -port D -portbit 1 -ctrl upset_select 4 10
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy2_q -port D -portbit 2 -ctrl upset_select 4 11
mutate -mode inv -module tmr_formal -cell $driver$u_dut.copy2_q -port D -portbit 3 -ctrl upset_select 4 12
opt_clean

[files]
common/hsl_assert.svh rtl/common/hsl_assert.svh
rtl/pkg/hsl_pkg.sv
rtl/common/hsl_tmr_reg.sv
dv/formal/tmr_formal.sv
