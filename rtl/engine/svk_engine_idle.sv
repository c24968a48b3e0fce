// ============================================================================
// svk_engine_idle.sv : per-carrier count of stale in-flight items
// ============================================================================

module svk_engine_idle
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned ISSUE_SOURCES = 2,
    parameter int unsigned RETIRE_SOURCES = 5,
    parameter int unsigned COUNT_BITS = 7
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  svk_carrier_state_t [  NUM_CARRIERS-1:0] regs_state,
    input  logic               [  NUM_CARRIERS-1:0] regs_restart,
    input  logic               [ ISSUE_SOURCES-1:0] issue_valid,
    input  svk_carrier_t       [ ISSUE_SOURCES-1:0] issue_carrier,
    input  logic               [RETIRE_SOURCES-1:0] retire_valid,
    input  svk_tag_t           [RETIRE_SOURCES-1:0] retire_tag,
    output logic               [  NUM_CARRIERS-1:0] engine_regs_idle
);

  typedef logic [COUNT_BITS-1:0] count_t;

  count_t [NUM_CARRIERS-1:0] held;
  count_t [NUM_CARRIERS-1:0] stale;

  // An item enters at its prefilter issue and leaves when it lands in a stage
  // buffer, is dropped or is accepted by svk_timing. A restart turns every
  // held item of the carrier stale, and nothing of the new epoch issues in the
  // restart clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held  <= '0;
      stale <= '0;
    end else begin
      for (int unsigned carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        count_t entering;
        count_t leaving;
        count_t leaving_stale;
        count_t held_next;

        entering      = '0;
        leaving       = '0;
        leaving_stale = '0;
        for (int unsigned source = 0; source < ISSUE_SOURCES; source++) begin
          if (issue_valid[source] && (32'(issue_carrier[source]) == carrier)) begin
            entering = entering + 1'b1;
          end
        end
        for (int unsigned source = 0; source < RETIRE_SOURCES; source++) begin
          if (retire_valid[source] && (32'(retire_tag[source].carrier) == carrier)) begin
            leaving = leaving + 1'b1;
            if (retire_tag[source].epoch != regs_state[carrier].epoch) begin
              leaving_stale = leaving_stale + 1'b1;
            end
          end
        end

        held_next = held[carrier] + entering - leaving;
        held[carrier] <= held_next;
        if (regs_restart[carrier]) begin
          stale[carrier] <= held_next;
        end else begin
          stale[carrier] <= stale[carrier] - leaving_stale;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      engine_regs_idle[carrier] = (stale[carrier] == '0);
    end
  end

endmodule
