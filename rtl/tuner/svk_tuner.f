rtl/tuner/svk_tuner.sv
