# Unit timing constraints

set clock_period 10.417
set clock_port clk_i

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 0.25 [get_clocks clk]

# Split the cycle between the two units of every path. With the clock
# uncertainty, a path through two units meets the cycle when the input and
# output delays add up to at least the period less the uncertainty, plus the
# wire between the units. The delays below add up to 10.5 ns, which leaves
# 0.333 ns for that wire. A path from a unit input straight to a unit output
# could never meet both delays, so no unit has one.
set unit_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 5.0 $unit_inputs
set_input_delay -clock clk -min 0.5 $unit_inputs

# Keep unit outputs 0.5 ns past the edge, which the 0.5 ns minimum input
# delay of the receiving unit assumes
set_output_delay -clock clk -max 5.5 [all_outputs]
set_output_delay -clock clk -min -0.5 [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $unit_inputs
set_load 0.02 [all_outputs]

# Before the clock tree the resets are single unbuffered nets to every
# asynchronous pin, so recovery and removal are left out until then. The
# pre-CTS hook of the layout removes this exception, and from the clock tree on
# both checks are timed and repaired.
set_false_path -to [all_registers -async_pins]
