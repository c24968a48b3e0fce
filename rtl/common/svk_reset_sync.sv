// ============================================================================
// svk_reset_sync.sv : reset synchronizer wrapper
// ============================================================================

module svk_reset_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_async_n,
  output logic rst_sync_n
);

  // The last stage drives the asynchronous resets of the block while the chain
  // itself shifts as data, which is the purpose of this cell.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] sync_chain;
  /* verilator lint_on SYNCASYNCNET */

  // Asserted asynchronously, released on the clock
  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      sync_chain <= '0;
    end else begin
      sync_chain <= {sync_chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_chain[STAGES-1];

endmodule
