rtl/rs/svk_rs_pkg.sv
rtl/rs/svk_rs_queue.sv
rtl/rs/svk_rs_berlekamp.sv
rtl/rs/svk_rs_chien.sv
rtl/rs/svk_rs_emit.sv
rtl/rs/svk_rs_decoder.sv
