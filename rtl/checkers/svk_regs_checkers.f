# bound checkers of this area
rtl/checkers/svk_regs_checker.sv
