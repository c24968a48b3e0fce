// ============================================================================
// svk_engine_checker_pkg.sv : filter engine event counts for testbenches
// ============================================================================

package svk_engine_checker_pkg;

  // Written by the bound checkers, read by the unit testbench at the end
  int unsigned prefilter_forwards[2];
  int unsigned prefilter_cold_forwards[2];
  int unsigned matched_forwards;
  int unsigned matched_cold_forwards;
  int unsigned input_fifo_peak;
  int unsigned urgent_norm_jobs;

  function automatic void note_prefilter_forward(input bit lane, input bit cold);
    prefilter_forwards[lane]++;
    if (cold) begin
      prefilter_cold_forwards[lane]++;
    end
  endfunction

  function automatic void note_matched_forward(input bit cold);
    matched_forwards++;
    if (cold) begin
      matched_cold_forwards++;
    end
  endfunction

  function automatic void note_fifo_level(input int unsigned level);
    if (level > input_fifo_peak) begin
      input_fifo_peak = level;
    end
  endfunction

  function automatic void note_urgent_norm_job();
    urgent_norm_jobs++;
  endfunction

endpackage
