// ============================================================================
// svk_common_checker_fifo.sv : svk_fifo handshake and level assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_common_checker_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned LEVEL_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic                  pop_valid,
    input logic                  pop_ready,
    input logic [     WIDTH-1:0] pop_data,
    input logic [LEVEL_BITS-1:0] level
);

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid & push_ready;
  assign pop_fire  = pop_valid & pop_ready;

  // Level bounds and flags
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) <= DEPTH);

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (level != LEVEL_BITS'(DEPTH)));

  a_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (level != '0));

  // No push accepted when full, no pop when empty
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    (level == LEVEL_BITS'(DEPTH)) |-> !push_fire);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (level == '0) |-> !pop_fire);

  // Level follows the accepted transfers
  a_level_update :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> level == $past(
      level
  ) + LEVEL_BITS'($past(
      push_fire
  )) - LEVEL_BITS'($past(
      pop_fire
  )));

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> level == '0);

  // Head item stays put while it waits
  a_pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && !pop_ready && !flush |=> pop_valid && $stable(
      pop_data
  ));

  a_pop_known :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> !$isunknown(pop_data));

endmodule

bind svk_fifo svk_common_checker_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .level     (level)
);
