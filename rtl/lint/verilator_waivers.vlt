`verilator_config
// Each waiver names its reason.
// Package constants serve several units and the register header; not every build reads each one.
lint_off -rule UNUSEDPARAM -file "*rtl/common/svk_pkg.sv"
