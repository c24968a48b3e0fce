rtl/carrier/svk_carrier.sv
