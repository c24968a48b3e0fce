// ============================================================================
// svk_framer_deinterleave_checker.sv : deinterleaver ownership and delay
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_framer_deinterleave_checker
  import svk_pkg::*;
  import svk_framer_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned ADDRESS_BITS       = $clog2(NUM_CARRIERS * CARRIER_MEMORY),
    localparam int unsigned LANE_BITS          = SCRAMBLER_BITS + BRANCH_BITS + PERIOD_BITS
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic             [      NUM_CARRIERS-1:0]              regs_restart,
    input logic                                                   accept,
    input logic             [CARRIER_INDEX_BITS-1:0]              carrier,
    input branch_t                                                branch,
    input logic             [      ADDRESS_BITS-1:0]              address,
    input logic             [                   7:0]              plain,
    input logic             [      NUM_CARRIERS-1:0][LANE_BITS-1:0] lanes,
    input pointer_t         [      NUM_CARRIERS-1:0][BRANCHES-2:0] pointers,
    input logic                                                   holding,
    input svk_byte_item_t                                         holding_item
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam branch_t LAST_BRANCH = branch_t'(BRANCHES - 1);

  function automatic int unsigned branch_start(input int unsigned lane, input branch_t cell_branch);
    return lane * CARRIER_MEMORY + branch_base(int'(cell_branch));
  endfunction

  // ==========================================================================
  // Context ownership
  // ==========================================================================
  a_access_in_branch :
  assert property (accept && branch != LAST_BRANCH |->
      int'(address) >= branch_start(int'(carrier), branch) &&
      int'(address) < branch_start(int'(carrier), branch) + branch_length(int'(branch)));

  for (genvar lane = 0; lane < NUM_CARRIERS; lane++) begin : g_lane
    a_context_isolation :
    assert property (!(accept && carrier == CARRIER_INDEX_BITS'(lane)) && !regs_restart[lane] |=>
        $stable(lanes[lane]) && $stable(pointers[lane]));

    for (genvar cell_branch = 0; cell_branch < BRANCHES - 1; cell_branch++) begin : g_branch
      a_pointer_range :
      assert property (int'(pointers[lane][cell_branch]) < branch_length(cell_branch));
    end
  end

  // ==========================================================================
  // Branch delay
  // ==========================================================================
  // Branch j returns the byte taken 17 (11 - j) visits of that branch
  // earlier. Bytes are kept by carrier, restart count, branch and visit, and
  // a visit with no byte that old is not checked.
  typedef longint unsigned key_t;

  logic [7:0] history     [key_t];
  key_t       visits      [NUM_CARRIERS][BRANCHES];
  logic [7:0] generation  [NUM_CARRIERS];
  logic       expect_valid;
  logic [7:0] expect_data;

  function automatic key_t history_key(input int unsigned lane, input logic [7:0] count,
                                       input branch_t cell_branch, input key_t visit);
    return (key_t'(lane) << 56) | (key_t'(count) << 48) | (key_t'(cell_branch) << 40) | visit;
  endfunction

  // The history is an associative array, which takes blocking writes only
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history.delete();
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        generation[lane] <= '0;
        for (int cell_branch = 0; cell_branch < BRANCHES; cell_branch++) begin
          visits[lane][cell_branch] <= '0;
        end
      end
      expect_valid <= 1'b0;
    end else begin
      key_t visit;
      key_t delay;
      key_t old_key;
      visit        = visits[carrier][branch];
      delay        = key_t'(branch_length(int'(branch)));
      old_key      = history_key(int'(carrier), generation[carrier], branch, visit - delay);
      expect_valid <= 1'b0;
      if (accept) begin
        if (delay == 0) begin
          expect_valid <= 1'b1;
          expect_data  <= plain;
        end else if (visit >= delay && history.exists(old_key)) begin
          expect_valid <= 1'b1;
          expect_data  <= history[old_key];
          history.delete(old_key);
        end
        if (delay != 0) begin
          history[history_key(int'(carrier), generation[carrier], branch, visit)] = plain;
        end
        visits[carrier][branch] <= visit + 1;
      end
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        if (regs_restart[lane]) begin
          generation[lane] <= generation[lane] + 1'b1;
          for (int cell_branch = 0; cell_branch < BRANCHES; cell_branch++) begin
            visits[lane][cell_branch] <= '0;
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  a_branch_delay :
  assert property (expect_valid |-> holding && holding_item.data == expect_data);

endmodule

bind svk_framer_deinterleave svk_framer_deinterleave_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_deinterleave_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .regs_restart(regs_restart),
    .accept      (issue && current),
    .carrier     (carrier),
    .branch      (branch),
    .address     (address),
    .plain       (plain),
    .lanes       (lanes),
    .pointers    (pointers),
    .holding     (deinterleave_holding),
    .holding_item(deinterleave_output_item)
);
