# bound checkers of this area
rtl/checkers/svk_carrier_checker.sv
