rtl/checkers/svk_output_checker.sv
rtl/checkers/svk_output_packet_checker.sv
