rtl/tuner/svk_tuner_tables_pkg.sv
rtl/tuner/svk_tuner_nco.sv
rtl/tuner/svk_tuner_cic.sv
rtl/tuner/svk_tuner_channel.sv
rtl/tuner/svk_tuner.sv
