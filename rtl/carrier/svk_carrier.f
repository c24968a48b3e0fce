rtl/carrier/svk_carrier_pkg.sv
rtl/carrier/svk_carrier_sine.sv
rtl/carrier/svk_carrier_rotator.sv
rtl/carrier/svk_carrier_reciprocal.sv
rtl/carrier/svk_carrier_decision.sv
rtl/carrier/svk_carrier_soft.sv
rtl/carrier/svk_carrier_estimator.sv
rtl/carrier/svk_carrier_parity.sv
rtl/carrier/svk_carrier_turn.sv
rtl/carrier/svk_carrier_burst.sv
rtl/carrier/svk_carrier_queue.sv
rtl/carrier/svk_carrier_output.sv
rtl/carrier/svk_carrier.sv
