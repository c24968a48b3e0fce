rtl/timing/svk_timing.sv
