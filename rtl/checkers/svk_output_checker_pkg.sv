// ============================================================================
// svk_output_checker_pkg.sv : output stage observations for testbenches
// ============================================================================

package svk_output_checker_pkg;

  // Complete packets held per carrier, written by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] complete_slots[svk_pkg::MAX_CARRIERS];
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
