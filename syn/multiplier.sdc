# ============================================================================
# multiplier.sdc : hardened tap multiplier, virtual clock, picoseconds
# ============================================================================

# The multiplier has no clock. Its arcs are modelled for the flops around it
# in the filter engine, so the block run gets a full period from input to output.
set clk_period 3000

create_clock -name clk -period $clk_period

set_input_delay  0 -clock clk [all_inputs]
set_output_delay 0 -clock clk [all_outputs]
