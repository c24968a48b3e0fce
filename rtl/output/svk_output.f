rtl/output/svk_output.sv
