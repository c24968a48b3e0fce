# ============================================================================
# constraint.sdc : 333.33 MHz single-clock constraints, picoseconds
# ============================================================================

# The flow reads the ABC delay target from the clk_period line
set clk_period          3000
set input_delay_max     600
set input_delay_min     50
set output_delay_max    600
set output_delay_min    50

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# rst_n is asynchronous and enters the reset synchronizer only
set_false_path -from [get_ports rst_n]
