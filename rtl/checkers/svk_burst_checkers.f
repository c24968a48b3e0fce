# bound checkers of this area
rtl/checkers/svk_burst_checker.sv
