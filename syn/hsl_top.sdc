# Herschel-BIB timing constraints

set clock_period 10.417
set clock_port clk_i

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 0.25 [get_clocks clk]

# Hit buses and fast commands arrive from the front end in the detector clock
set data_inputs [list hit_valid_i* hit_data_i* fast_cmd_i*]
set_input_delay -clock clk -max 3.5 [get_ports $data_inputs]
set_input_delay -clock clk -min 0.5 [get_ports $data_inputs]

# I2C pins are oversampled through synchronizers, so they only need bounded delays
set slow_inputs [list i2c_scl_i i2c_sda_i]
set_input_delay -clock clk -max 3.5 [get_ports $slow_inputs]
set_input_delay -clock clk -min 0.5 [get_ports $slow_inputs]

# Reset is asserted asynchronously and released through the reset synchronizer,
# whose outputs are timed like every other register output. The path from the
# pad into the synchronizer's asynchronous pins is therefore not timed.
set_input_delay -clock clk -max 3.5 [get_ports rst_ni]
set_input_delay -clock clk -min 0.5 [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# Before placement the synchronized reset is one unbuffered net to thousands of
# asynchronous pins, so only data pins are timed. Once the layout has built the
# reset tree, HSL_RESET_TREE_BUILT=1 times recovery and removal as well.
if {![info exists ::env(HSL_RESET_TREE_BUILT)] || !$::env(HSL_RESET_TREE_BUILT)} {
  set_false_path -to [all_registers -async_pins]
}

# Output word to the serializer and the I2C data driver. The negative minimum
# delay leaves the serializer 0.5 ns of hold after the edge.
set outputs [list out_data_o* out_ctrl_o i2c_sda_oe_o]
set_output_delay -clock clk -max 3.0 [get_ports $outputs]
set_output_delay -clock clk -min -0.5 [get_ports $outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
