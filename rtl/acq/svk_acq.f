rtl/acq/svk_acq.sv
