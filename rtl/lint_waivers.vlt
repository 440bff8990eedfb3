`verilator_config

// Every unit imports a whole package and uses a few of its constants
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// An output connected by name to nothing, as in .full_o(), is left open on purpose
lint_off -rule PINCONNECTEMPTY

// The assertion macros disable on the reset, which Verilator counts as a
// synchronous use of the asynchronous reset net
lint_off -rule SYNCASYNCNET

// The record of written words and the first-edge flag are a simulation-only
// checker, set at declaration
lint_off -rule PROCASSINIT -file "*rtl/common/hsl_ram_sp.sv" -match "*written_q*"
lint_off -rule PROCASSINIT -file "*rtl/common/hsl_ram_sp.sv" -match "*first_edge_q*"

// The SRAM macro models come from the PDK and are not ours to lint
lint_off -file "*sg13g2_sram/verilog/*"
