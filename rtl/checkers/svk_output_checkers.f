rtl/checkers/svk_output_checker.sv
