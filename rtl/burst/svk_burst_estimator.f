# after svk_burst_pkg.sv, with svk_carrier_sine, svk_carrier_rotator and
# svk_carrier_reciprocal from the carrier list
rtl/burst/svk_burst_estimator_pkg.sv
rtl/burst/svk_burst_hold.sv
rtl/burst/svk_burst_sqrt.sv
rtl/burst/svk_burst_arctangent.sv
rtl/burst/svk_burst_centre.sv
rtl/burst/svk_burst_timing.sv
rtl/burst/svk_burst_gain.sv
rtl/burst/svk_burst_handoff.sv
rtl/burst/svk_burst_estimator.sv
