rtl/checkers/svk_rs_decoder_checker.sv
rtl/checkers/svk_rs_syndrome_checker.sv
