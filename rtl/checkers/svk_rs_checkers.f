rtl/checkers/svk_rs_decoder_checker.sv
