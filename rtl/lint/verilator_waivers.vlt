`verilator_config
// Each waiver names its reason.
// Package constants serve several units and the register header; not every build reads each one.
lint_off -rule UNUSEDPARAM -file "*rtl/common/svk_pkg.sv"
// The acquisition engine taps the symbol stream for its interpolants and never reads the burst positions.
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/svk_acq_collect.sv" -match "*timing_acq_item*"
// The resolver takes its ready from the symbol FIFO's push_ready, and only its checker and testbench read the level.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resolver/svk_resolver_front.sv" -match "*fifo_level*"
