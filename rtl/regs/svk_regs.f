rtl/regs/svk_regs_pkg.sv
rtl/regs/svk_regs_ratio_table.sv
rtl/regs/svk_regs_rule_check.sv
rtl/regs/svk_regs_events.sv
rtl/regs/svk_regs_shadow.sv
rtl/regs/svk_regs.sv
