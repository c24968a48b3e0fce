# bound checkers of this area
rtl/checkers/svk_resolver_checker.sv
