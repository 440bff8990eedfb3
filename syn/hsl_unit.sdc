# Unit timing constraints: one clock, and every other port given half a cycle

set clock_period 10.417
set clock_port clk_i

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 0.25 [get_clocks clk]

# Inputs and outputs of a unit meet other units, so each side takes half of the cycle
set_input_delay -clock clk -max 5.0 [all_inputs]
set_input_delay -clock clk -min 0.5 [all_inputs]
set_output_delay -clock clk -max 5.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]
