rtl/regs/svk_regs.sv
