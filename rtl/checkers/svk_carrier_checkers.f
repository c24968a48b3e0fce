# bound checkers of this area
rtl/checkers/svk_carrier_checker.sv
rtl/checkers/svk_carrier_queue_checker.sv
