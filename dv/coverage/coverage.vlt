`verilator_config
// ============================================================================
// coverage.vlt : no line coverage in testbenches and checkers
// ============================================================================

coverage_off -file "dv/*"
coverage_off -file "rtl/checkers/*"
coverage_off -file "*/verilated_std.sv"
