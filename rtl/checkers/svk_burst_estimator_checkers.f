# bound checkers of the burst estimator
rtl/checkers/svk_burst_estimator_checker.sv
