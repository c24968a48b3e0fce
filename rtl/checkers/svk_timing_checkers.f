# bound checkers of this area
rtl/checkers/svk_timing_checker.sv
rtl/checkers/svk_timing_control_checker.sv
