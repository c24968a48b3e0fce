rtl/framer/svk_framer.sv
