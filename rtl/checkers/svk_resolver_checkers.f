# bound checkers of this area
rtl/checkers/svk_resolver_checker.sv
rtl/checkers/svk_resolver_checker_front.sv
