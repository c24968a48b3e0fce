// ============================================================================
// svk_formal_acs_pair.sv : path-metric separation of two carriers
// ============================================================================

module svk_formal_acs_pair
  import svk_pkg::*;
  import svk_viterbi_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned SOFT_WIDTH = 4,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned STEP_WIDTH = 2 * SOFT_WIDTH + 3
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input svk_carrier_state_t [      NUM_CARRIERS-1:0] regs_state,
    input svk_carrier_state_t [      NUM_CARRIERS-1:0] lone_other_state,
    input logic               [      NUM_CARRIERS-1:0] restart,
    input logic                                        issue,
    input logic               [CARRIER_INDEX_BITS-1:0] issue_carrier,
    input logic               [        INPUT_BITS-1:0] input_base,
    input logic               [         RING_BITS-1:0] ring_base,
    input logic               [        STEP_WIDTH-1:0] step,
    input logic                                        known,
    input logic               [        BLOCK_BITS-1:0] last_step,
    input logic                                        flush
);

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Registers without reset or update start at any value and keep it
  carrier_index_t watched;

  always @(posedge clk) begin
    watched <= watched;
  end

  logic                                  first_cycle = 1'b1;
  logic                                  shared_busy;
  svk_carrier_state_t [NUM_CARRIERS-1:0] past_state;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    past_state  <= regs_state;
  end

  // A carrier's state changes only with its restart, which advances the
  // epoch. Both copies power up with the same saved word for the watched
  // carrier, and the other carrier's word is free in each.
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
      assume (u_lone.u_metrics.g_flop.memory[watched] == u_shared.u_metrics.g_flop.memory[watched]);
    end
    assume (int'(watched) < NUM_CARRIERS);
    assume (int'(issue_carrier) < NUM_CARRIERS);
    assume (!(issue && shared_busy));
    if (!first_cycle) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (restart[carrier]) begin
          assume (regs_state[carrier].epoch == past_state[carrier].epoch + 1'b1);
        end else begin
          assume (regs_state[carrier] == past_state[carrier]);
        end
      end
    end
  end

  // The lone copy sees the watched carrier's state and restart and nothing
  // of the other
  svk_carrier_state_t [NUM_CARRIERS-1:0] lone_state;
  logic               [NUM_CARRIERS-1:0] lone_restart;

  always_comb begin
    lone_state = lone_other_state;
    lone_state[watched] = regs_state[watched];
    lone_restart = '0;
    lone_restart[watched] = restart[watched];
  end

  // ==========================================================================
  // Shared copy, every carrier, and lone copy, the watched carrier only
  // ==========================================================================
  carrier_index_t                    shared_carrier;
  svk_epoch_t                        shared_epoch;
  logic                              shared_cancelled;
  logic                              shared_done;
  logic                              shared_input_read;
  carrier_index_t                    shared_input_carrier;
  logic           [  INPUT_BITS-1:0] shared_input_address;
  logic                              shared_ring_write;
  carrier_index_t                    shared_ring_carrier;
  logic           [   RING_BITS-1:0] shared_ring_slot;
  logic           [        STATES:0] shared_ring_decisions;
  logic           [  STATE_BITS-1:0] shared_best_state;

  logic                              lone_issue;
  logic                              lone_busy;
  carrier_index_t                    lone_carrier;
  svk_epoch_t                        lone_epoch;
  logic                              lone_cancelled;
  logic                              lone_done;
  logic                              lone_input_read;
  carrier_index_t                    lone_input_carrier;
  logic           [  INPUT_BITS-1:0] lone_input_address;
  logic                              lone_ring_write;
  carrier_index_t                    lone_ring_carrier;
  logic           [   RING_BITS-1:0] lone_ring_slot;
  logic           [        STATES:0] lone_ring_decisions;
  logic           [  STATE_BITS-1:0] lone_best_state;

  // Saved-metrics flags as the scheduler keeps them
  logic           [NUM_CARRIERS-1:0] metrics_valid;
  logic                              shared_current;

  assign lone_issue = issue && issue_carrier == watched;
  assign shared_current = shared_done && regs_state[shared_carrier].enable &&
                          regs_state[shared_carrier].epoch == shared_epoch && !shared_cancelled &&
                          !restart[shared_carrier];

  always @(posedge clk) begin
    if (!rst_n) begin
      metrics_valid <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (restart[carrier]) begin
          metrics_valid[carrier] <= 1'b0;
        end else if (shared_current && int'(shared_carrier) == carrier) begin
          metrics_valid[carrier] <= 1'b1;
        end
      end
    end
  end

  svk_viterbi_acs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_shared (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_state                (regs_state),
      .regs_restart              (restart),
      .schedule_acs_issue        (issue),
      .schedule_acs_carrier      (issue_carrier),
      .schedule_acs_input_base   (input_base),
      .schedule_acs_ring_base    (ring_base),
      .schedule_acs_metrics_valid(metrics_valid[issue_carrier]),
      .schedule_acs_known        (known),
      .schedule_acs_last_step    (last_step),
      .schedule_acs_flush        (flush),
      .acs_schedule_busy         (shared_busy),
      .acs_schedule_carrier      (shared_carrier),
      .acs_schedule_epoch        (shared_epoch),
      .acs_schedule_cancelled    (shared_cancelled),
      .acs_schedule_last_step    (),
      .acs_schedule_flush        (),
      .acs_input_read            (shared_input_read),
      .acs_input_carrier         (shared_input_carrier),
      .acs_input_address         (shared_input_address),
      .input_acs_step            (step),
      .acs_ring_write            (shared_ring_write),
      .acs_ring_carrier          (shared_ring_carrier),
      .acs_ring_slot             (shared_ring_slot),
      .acs_ring_decisions        (shared_ring_decisions),
      .acs_ring_last             (),
      .acs_schedule_done         (shared_done),
      .acs_schedule_best_state   (shared_best_state)
  );

  svk_viterbi_acs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_lone (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_state                (lone_state),
      .regs_restart              (lone_restart),
      .schedule_acs_issue        (lone_issue),
      .schedule_acs_carrier      (watched),
      .schedule_acs_input_base   (input_base),
      .schedule_acs_ring_base    (ring_base),
      .schedule_acs_metrics_valid(metrics_valid[watched]),
      .schedule_acs_known        (known),
      .schedule_acs_last_step    (last_step),
      .schedule_acs_flush        (flush),
      .acs_schedule_busy         (lone_busy),
      .acs_schedule_carrier      (lone_carrier),
      .acs_schedule_epoch        (lone_epoch),
      .acs_schedule_cancelled    (lone_cancelled),
      .acs_schedule_last_step    (),
      .acs_schedule_flush        (),
      .acs_input_read            (lone_input_read),
      .acs_input_carrier         (lone_input_carrier),
      .acs_input_address         (lone_input_address),
      .input_acs_step            (step),
      .acs_ring_write            (lone_ring_write),
      .acs_ring_carrier          (lone_ring_carrier),
      .acs_ring_slot             (lone_ring_slot),
      .acs_ring_decisions        (lone_ring_decisions),
      .acs_ring_last             (),
      .acs_schedule_done         (lone_done),
      .acs_schedule_best_state   (lone_best_state)
  );

  // ==========================================================================
  // Watched carrier's blocks agree in both copies
  // ==========================================================================
  logic watched_block;

  assign watched_block = shared_busy && shared_carrier == watched;

  always_comb begin
    if (rst_n) begin
      assert (lone_busy == watched_block);
      if (watched_block) begin
        assert (lone_epoch == shared_epoch);
        assert (lone_cancelled == shared_cancelled);
        assert (lone_input_read == shared_input_read);
        assert (lone_input_carrier == shared_input_carrier &&
                lone_input_address == shared_input_address);
        assert (lone_ring_write == shared_ring_write);
        if (shared_ring_write) begin
          assert (lone_ring_carrier == shared_ring_carrier && lone_ring_slot == shared_ring_slot &&
                  lone_ring_decisions == shared_ring_decisions);
        end
        assert (lone_done == shared_done);
        if (shared_done) begin
          assert (lone_best_state == shared_best_state);
        end
      end

      // Context write-back and the saved word of the watched carrier
      if (u_shared.u_metrics.write_enable && u_shared.u_metrics.write_address == watched) begin
        assert (u_lone.u_metrics.write_enable &&
                u_lone.u_metrics.write_data == u_shared.u_metrics.write_data);
      end
      if (u_lone.u_metrics.write_enable) begin
        assert (u_shared.u_metrics.write_enable && u_lone.u_metrics.write_address == watched &&
                u_shared.u_metrics.write_address == watched);
      end
    end

    // Reset leaves the context RAM alone
    assert (u_lone.u_metrics.g_flop.memory[watched] == u_shared.u_metrics.g_flop.memory[watched]);
  end

  // ==========================================================================
  // Supporting invariants
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // Step counter of each copy rests at zero between blocks
      if (!u_shared.read_active) begin
        assert (u_shared.read_index == '0);
      end
      if (!u_lone.read_active) begin
        assert (u_lone.read_index == '0);
      end

      // and stays within the block, whatever its length
      if (u_shared.read_active) begin
        assert (u_shared.read_index <= u_shared.block_last_step);
      end

      // Block pipeline of the shared copy
      assert (3'(u_shared.tree_valid_a) + 3'(u_shared.tree_valid_b) +
              3'(u_shared.tree_valid_c) + 3'(u_shared.final_s3) <= 3'd1);
      if (u_shared.read_active || u_shared.step_valid_s1 || u_shared.step_valid_s2 ||
          u_shared.ring_write_s3 || u_shared.final_s3 || u_shared.tree_valid_a ||
          u_shared.tree_valid_b || u_shared.tree_valid_c) begin
        assert (u_shared.busy);
      end
      if (u_shared.final_s3 || u_shared.tree_valid_a || u_shared.tree_valid_b ||
          u_shared.tree_valid_c) begin
        assert (!u_shared.read_active && !u_shared.step_valid_s1 && !u_shared.step_valid_s2);
      end
      if (u_shared.step_last_s2) begin
        assert (u_shared.step_valid_s2 && !u_shared.read_active && !u_shared.step_valid_s1);
      end
      if (u_shared.step_valid_s1 && !u_shared.step_first_s1) begin
        assert (u_shared.step_valid_s2);
      end
      if (u_shared.step_valid_s1 && u_shared.step_first_s1) begin
        assert (!u_shared.step_valid_s2);
      end
      if (u_shared.final_s3) begin
        assert (u_shared.ring_write_s3);
      end

      // Lone copy follows the shared one while the watched carrier runs
      if (watched_block) begin
        assert (u_lone.block_carrier == u_shared.block_carrier &&
                u_lone.block_input_base == u_shared.block_input_base &&
                u_lone.block_ring_base == u_shared.block_ring_base &&
                u_lone.block_metrics_valid == u_shared.block_metrics_valid &&
                u_lone.block_known == u_shared.block_known &&
                u_lone.block_last_step == u_shared.block_last_step &&
                u_lone.block_flush == u_shared.block_flush);
        assert (u_lone.read_active == u_shared.read_active &&
                u_lone.read_index == u_shared.read_index);
        assert (u_lone.step_valid_s1 == u_shared.step_valid_s1 &&
                u_lone.step_valid_s2 == u_shared.step_valid_s2 &&
                u_lone.step_last_s2 == u_shared.step_last_s2 &&
                u_lone.ring_write_s3 == u_shared.ring_write_s3 &&
                u_lone.final_s3 == u_shared.final_s3 &&
                u_lone.tree_valid_a == u_shared.tree_valid_a &&
                u_lone.tree_valid_b == u_shared.tree_valid_b &&
                u_lone.tree_valid_c == u_shared.tree_valid_c);
        if (u_shared.step_valid_s1) begin
          assert (u_lone.step_first_s1 == u_shared.step_first_s1 &&
                  u_lone.step_last_s1 == u_shared.step_last_s1 &&
                  u_lone.step_slot_s1 == u_shared.step_slot_s1);
        end
        if (u_shared.step_valid_s2) begin
          assert (u_lone.step_slot_s2 == u_shared.step_slot_s2 &&
                  u_lone.step_change_s2 == u_shared.step_change_s2 &&
                  u_lone.branch_s2 == u_shared.branch_s2);
        end
        if (u_shared.step_valid_s2 || u_shared.final_s3) begin
          assert (u_lone.metric == u_shared.metric);
        end
        if (u_shared.block_metrics_valid) begin
          assert (u_lone.metric_load == u_shared.metric_load);
        end
        if (u_shared.tree_valid_a) begin
          assert (u_lone.tree_metric_a == u_shared.tree_metric_a &&
                  u_lone.tree_state_a == u_shared.tree_state_a);
        end
        if (u_shared.tree_valid_b) begin
          assert (u_lone.tree_metric_b == u_shared.tree_metric_b &&
                  u_lone.tree_state_b == u_shared.tree_state_b);
        end
        if (u_shared.tree_valid_c) begin
          assert (u_lone.best_state == u_shared.best_state);
        end
      end else begin
        assert (!u_lone.read_active && !u_lone.step_valid_s1 && !u_lone.step_valid_s2 &&
                !u_lone.step_last_s2 && !u_lone.ring_write_s3 && !u_lone.final_s3 &&
                !u_lone.tree_valid_a && !u_lone.tree_valid_b && !u_lone.tree_valid_c);
      end
    end
  end

endmodule
