# bound checkers of this area
rtl/checkers/svk_output_checker_pkg.sv
rtl/checkers/svk_output_checker.sv
rtl/checkers/svk_output_packet_checker.sv
