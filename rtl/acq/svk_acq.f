rtl/acq/svk_acq_table_pkg.sv
rtl/acq/svk_acq_pkg.sv
rtl/acq/svk_acq_power.sv
rtl/acq/svk_acq_eighth.sv
rtl/acq/svk_acq_butterfly.sv
rtl/acq/svk_acq_twiddle.sv
rtl/acq/svk_acq_fft.sv
rtl/acq/svk_acq_collect.sv
rtl/acq/svk_acq_pass.sv
rtl/acq/svk_acq.sv
