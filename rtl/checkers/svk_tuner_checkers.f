# bound checkers of this area
rtl/checkers/svk_tuner_checker.sv
