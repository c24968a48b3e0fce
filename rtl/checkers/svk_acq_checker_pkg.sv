// ============================================================================
// svk_acq_checker_pkg.sv : acquisition observations for testbenches
// ============================================================================

package svk_acq_checker_pkg;

  // Written by the bound checker, read by the unit testbench
  /* verilator lint_off UNUSEDSIGNAL */
  longint unsigned spectrum[1024];
  longint          fold_correlation;
  bit              frame_write;
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
