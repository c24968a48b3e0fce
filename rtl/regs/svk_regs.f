rtl/regs/svk_regs_pkg.sv
rtl/regs/svk_regs_ratio_table.sv
rtl/regs/svk_regs_rule_check.sv
rtl/regs/svk_regs_mode_check.sv
rtl/regs/svk_regs_burst_length.sv
rtl/regs/svk_regs_apb.sv
rtl/regs/svk_regs_shadow.sv
rtl/regs/svk_regs_sequencer.sv
rtl/regs/svk_regs_events.sv
rtl/regs/svk_regs_status.sv
rtl/regs/svk_regs.sv
