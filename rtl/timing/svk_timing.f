rtl/timing/svk_timing_pkg.sv
rtl/timing/svk_timing_burst.sv
rtl/timing/svk_timing_control.sv
rtl/timing/svk_timing_farrow.sv
rtl/timing/svk_timing_detector.sv
rtl/timing/svk_timing_loop.sv
rtl/timing/svk_timing_output.sv
rtl/timing/svk_timing.sv
