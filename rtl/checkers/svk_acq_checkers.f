# bound checkers of this area
rtl/checkers/svk_acq_checker_pkg.sv
rtl/checkers/svk_acq_checker.sv
