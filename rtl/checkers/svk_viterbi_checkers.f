# bound checkers of this area
rtl/checkers/svk_viterbi_checker.sv
rtl/checkers/svk_viterbi_acs_checker.sv
