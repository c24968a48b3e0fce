# ============================================================================
# constraint.sdc : 333.33 MHz single-clock constraints, picoseconds
# ============================================================================

# The flow reads the ABC delay target from the clk_period line
set clk_period          3000
set input_delay_max     600
set input_delay_min     50
set output_delay_max    600
set output_delay_min    50

# A unit synthesized or laid out alone (SVK_IO_DELAY set by the flow config)
# sees every input arrive and every output required at half the period, so
# that two units meeting this budget also meet the clock across their boundary
if {[info exists ::env(SVK_IO_DELAY)]} {
  set input_delay_max  $::env(SVK_IO_DELAY)
  set output_delay_max $::env(SVK_IO_DELAY)
}

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# rst_n is asynchronous and enters the reset synchronizer only. A unit run
# with SVK_RESET_TIMED set keeps the input delays on rst_n instead, because
# there it is the synchronized reset, and times recovery and removal at the
# unit flops.
if {![info exists ::env(SVK_RESET_TIMED)]} {
  set_false_path -from [get_ports rst_n]
}
