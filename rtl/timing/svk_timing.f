rtl/timing/svk_timing_farrow.sv
rtl/timing/svk_timing.sv
