# Unit layout constraints

set clock_period 10.417
set clock_port clk_i

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 0.25 [get_clocks clk]

# Every unit input is launched by a register of a neighbouring unit or of the
# top, the reset synchronizer included, so all inputs share one budget
set unit_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 3.5 $unit_inputs
set_input_delay -clock clk -min 0.5 $unit_inputs

# Unit outputs are captured by registers of a neighbouring unit. The negative
# minimum delay asks the data to hold 0.5 ns past the edge at the port.
set_output_delay -clock clk -max 3.0 [all_outputs]
set_output_delay -clock clk -min -0.5 [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $unit_inputs
set_load 0.02 [all_outputs]

# Before the clock tree the resets are single unbuffered nets to every
# asynchronous pin, so recovery and removal are left out until then. The
# pre-CTS hook of the layout removes this exception, and from the clock tree on
# both checks are timed and repaired.
set_false_path -to [all_registers -async_pins]
