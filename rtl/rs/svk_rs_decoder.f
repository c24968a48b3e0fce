rtl/rs/svk_rs_decoder.sv
