# bound checkers of this area
rtl/checkers/svk_timing_checker.sv
