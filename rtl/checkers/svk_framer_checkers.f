rtl/checkers/svk_framer_checker.sv
