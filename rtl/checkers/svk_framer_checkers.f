rtl/checkers/svk_framer_checker.sv
rtl/checkers/svk_framer_checker_hunt.sv
rtl/checkers/svk_framer_deinterleave_checker.sv
rtl/checkers/svk_framer_sync_checker.sv
