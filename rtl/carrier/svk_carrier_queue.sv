// ============================================================================
// svk_carrier_queue.sv : input queue, issue out of order by carrier
// ============================================================================

module svk_carrier_queue
  import svk_pkg::*;
  import svk_carrier_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    parameter  int unsigned DEPTH              = NUM_CARRIERS + 2,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  svk_carrier_state_t [      NUM_CARRIERS-1:0] regs_state,
    input  logic                                        push_valid,
    output logic                                        push_ready,
    input  svk_carrier_input_t                          push_item,
    input  logic               [      NUM_CARRIERS-1:0] carrier_free,
    output logic                                        pop_valid,
    input  logic                                        pop_ready,
    output svk_carrier_input_t                          pop_item,
    output logic               [CARRIER_INDEX_BITS-1:0] pop_carrier,
    output logic               [             DEPTH-1:0] slot_valid,
    output svk_carrier_input_t [             DEPTH-1:0] slot_item
);

  typedef logic [CARRIER_INDEX_BITS-1:0] index_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Entries
  // ==========================================================================
  // older_q[e][f]: entry f was taken before entry e. ahead_q[e][f]: entry f is
  // also of the carrier of e, so e must wait for it. Both rows are written
  // when e is taken, from the entries present then.
  logic               [DEPTH-1:0]            valid_q;
  svk_carrier_input_t [DEPTH-1:0]            item_q;
  logic               [DEPTH-1:0][DEPTH-1:0] older_q;
  logic               [DEPTH-1:0][DEPTH-1:0] ahead_q;
  logic                                      ready_q;
  index_t             [DEPTH-1:0]            entry_carrier;
  logic               [DEPTH-1:0]            entry_stale;
  logic               [DEPTH-1:0]            entry_blocked;
  logic               [DEPTH-1:0]            entry_eligible;
  logic               [DEPTH-1:0]            entry_select;
  logic               [DEPTH-1:0]            entry_leave;
  logic               [DEPTH-1:0]            entry_write;
  logic               [DEPTH-1:0]            valid_next;
  logic                                      push;
  index_t                                    push_carrier;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      entry_carrier[entry] = carrier_index(item_q[entry].symbol.tag.carrier);
      entry_stale[entry]   = is_stale(item_q[entry].symbol.tag, regs_state[entry_carrier[entry]]);
    end
  end

  // ==========================================================================
  // Issue: the oldest entry whose carrier is free and has nothing older here
  // ==========================================================================
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      entry_blocked[entry] = 1'b0;
      for (int other = 0; other < DEPTH; other++) begin
        if (valid_q[other] && ahead_q[entry][other]) begin
          entry_blocked[entry] = 1'b1;
        end
      end
      entry_eligible[entry] = valid_q[entry] && !entry_blocked[entry] &&
                              carrier_free[entry_carrier[entry]];
    end
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      entry_select[entry] = entry_eligible[entry];
      for (int other = 0; other < DEPTH; other++) begin
        if (entry_eligible[other] && older_q[entry][other]) begin
          entry_select[entry] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    pop_valid   = |entry_select;
    pop_item    = '0;
    pop_carrier = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (entry_select[entry]) begin
        pop_item    = pop_item | item_q[entry];
        pop_carrier = pop_carrier | entry_carrier[entry];
      end
    end
  end

  // ==========================================================================
  // Take and release
  // ==========================================================================
  // A stale entry leaves in the clock in which it is seen. Staleness is kept
  // off the issue path, so an offered entry can be stale and C0 discards it.
  assign push_ready   = ready_q;
  assign push         = push_valid && push_ready;
  assign push_carrier = carrier_index(push_item.symbol.tag.carrier);

  always_comb begin
    entry_write = '0;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        entry_write = '0;
        entry_write[entry] = push;
      end
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      entry_leave[entry] = (entry_select[entry] && pop_ready) || (valid_q[entry] && entry_stale[entry]);
      valid_next[entry] = (valid_q[entry] && !entry_leave[entry]) || entry_write[entry];
    end
  end

  // A new entry is younger than every entry present, and no earlier entry
  // waits for it, so its column is cleared in every other row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      ready_q <= 1'b1;
      older_q <= '0;
      ahead_q <= '0;
    end else begin
      valid_q <= valid_next;
      ready_q <= !(&valid_next);
      for (int entry = 0; entry < DEPTH; entry++) begin
        for (int other = 0; other < DEPTH; other++) begin
          if (entry_write[entry]) begin
            older_q[entry][other] <= valid_q[other];
            ahead_q[entry][other] <= valid_q[other] && (entry_carrier[other] == push_carrier);
          end else if (entry_write[other]) begin
            older_q[entry][other] <= 1'b0;
            ahead_q[entry][other] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (entry_write[entry]) begin
        item_q[entry] <= push_item;
      end
    end
  end

  // Entries for the idle report
  assign slot_valid = valid_q;
  assign slot_item  = item_q;

endmodule
