rtl/burst/svk_burst_pkg.sv
-f rtl/burst/svk_burst_estimator.f
rtl/burst/svk_burst_correlator.sv
rtl/burst/svk_burst_queue.sv
rtl/burst/svk_burst.sv
