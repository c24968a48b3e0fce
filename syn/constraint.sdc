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
set port_clock clk

# A unit synthesized or laid out alone (SVK_IO_DELAY set by the flow config)
# sees every input arrive and every output required at half the period, so
# that two units meeting this budget also meet the clock across their boundary
if {[info exists ::env(SVK_IO_DELAY)]} {
  set input_delay_max  $::env(SVK_IO_DELAY)
  set output_delay_max $::env(SVK_IO_DELAY)

  # Minimum delays of 0 ps on both sides, so that the output hold check of
  # one unit and the input hold check of its neighbour meet at the same
  # instant and their hold slacks add up across the boundary
  set input_delay_min  0
  set output_delay_min 0

  # Port delays of a unit run refer to a virtual clock that arrives with the
  # insertion delay of the chip tree at the unit boundary, because the flops
  # of the neighbouring unit see that delay too. 200 ps lies between the tree
  # latencies of the framer, RS decoder and register file at BC (137 to
  # 187 ps) and WC (211 to 262 ps). Before clock tree synthesis the unit's own
  # clock carries the same latency as an ideal figure, so the ports are timed
  # alike before and after the tree is built.
  set boundary_latency 200
  create_clock -name clk_boundary -period $clk_period
  set_clock_latency -source $boundary_latency [get_clocks clk_boundary]
  set_clock_latency $boundary_latency [get_clocks clk]
  set port_clock clk_boundary
}

set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $input_delay_max  -clock $port_clock $data_inputs
set_input_delay  -min $input_delay_min  -clock $port_clock $data_inputs
set_output_delay -max $output_delay_max -clock $port_clock [all_outputs]
set_output_delay -min $output_delay_min -clock $port_clock [all_outputs]

# rst_n is asynchronous and enters the reset synchronizer only. A unit run
# with SVK_RESET_TIMED set keeps the input delays on rst_n instead, because
# there it is the synchronized reset, and times recovery and removal at the
# unit flops.
if {![info exists ::env(SVK_RESET_TIMED)]} {
  set_false_path -from [get_ports rst_n]
}
