# bound checkers of this area
rtl/checkers/svk_common_checker_fifo.sv
rtl/checkers/svk_common_checker_ram_1r1w.sv
rtl/checkers/svk_common_checker_ram_1rw.sv
rtl/checkers/svk_common_checker_context_store.sv
rtl/checkers/svk_common_checker_input_buffer.sv
