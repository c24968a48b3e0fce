// ============================================================================
// svk_burst.sv : burst detector and estimator unit
// ============================================================================

module svk_burst
  import svk_pkg::*;
  import svk_burst_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic clk,
    input logic rst_n,

    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] regs_restart,

    input logic                                      timing_burst_valid,
    input svk_burst_interp_item_t                    timing_burst_item,
    input logic                   [NUM_CARRIERS-1:0] timing_burst_rearm,

    output logic                    burst_timing_valid,
    output svk_burst_handoff_item_t burst_timing_item,

    output logic              burst_regs_status_valid,
    output svk_burst_status_t burst_regs_status,

    output logic [NUM_CARRIERS-1:0] burst_regs_idle
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  localparam int unsigned INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned WINDOWS = 2 * NUM_CARRIERS;
  localparam int unsigned ADDRESS_BITS = $clog2(WINDOWS);
  localparam int unsigned Z_WORD_WIDTH = POWER_WIDTH + WINDOW_PRODUCTS * 2 * PRODUCT_WIDTH;
  localparam int unsigned X_WORD_WIDTH = $bits(svk_burst_window_t);
  localparam int unsigned HELD_STAGES = 7;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [ADDRESS_BITS-1:0] address_t;

  // Builds with fewer carriers ignore the upper tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t carrier_index(input svk_carrier_t carrier);
    return index_t'(carrier);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Arming and window valid flops
  // ==========================================================================
  // A restart or a rearm clears both windows of the carrier and arms it. Its
  // RAM words are not touched, their valid flops make them read as zero.
  logic                 [NUM_CARRIERS-1:0] window_clear;
  logic                 [NUM_CARRIERS-1:0] carrier_armed;
  logic                 [     WINDOWS-1:0] z_word_valid;
  logic                                    correlator_queue_valid;
  svk_burst_detection_t                    correlator_queue_detection;
  logic                                    z_write_enable;
  address_t                                z_write_address;

  assign window_clear = regs_restart | timing_burst_rearm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_armed <= '1;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (window_clear[carrier]) begin
          carrier_armed[carrier] <= 1'b1;
        end else if (correlator_queue_valid && (carrier_index(
                correlator_queue_detection.tag.carrier
            ) == index_t'(carrier))) begin
          carrier_armed[carrier] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_word_valid <= '0;
    end else begin
      for (int window = 0; window < WINDOWS; window++) begin
        if (window_clear[window>>1]) begin
          z_word_valid[window] <= 1'b0;
        end else if (z_write_enable && (z_write_address == address_t'(window))) begin
          z_word_valid[window] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Correlator
  // ==========================================================================
  logic                                                z_read_enable;
  address_t                                            z_read_address;
  logic              [Z_WORD_WIDTH-1:0]                z_read_data;
  logic              [Z_WORD_WIDTH-1:0]                z_write_data;
  logic                                                x_write_enable;
  address_t                                            x_write_address;
  svk_burst_window_t                                   x_write_data;
  logic              [X_WORD_WIDTH-1:0]                x_write_mask;
  logic              [     WINDOWS-1:0]                x_window_full;
  logic              [     WINDOWS-1:0][SLOT_BITS-1:0] x_slot_next;
  logic              [ HELD_STAGES-1:0]                held_valid;
  svk_tag_t          [ HELD_STAGES-1:0]                held_tag;

  svk_burst_correlator #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_correlator (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_config               (regs_config),
      .regs_state                (regs_state),
      .window_clear              (window_clear),
      .carrier_armed             (carrier_armed),
      .z_word_valid              (z_word_valid),
      .timing_burst_valid        (timing_burst_valid),
      .timing_burst_item         (timing_burst_item),
      .z_read_enable             (z_read_enable),
      .z_read_address            (z_read_address),
      .z_read_data               (z_read_data),
      .z_write_enable            (z_write_enable),
      .z_write_address           (z_write_address),
      .z_write_data              (z_write_data),
      .x_write_enable            (x_write_enable),
      .x_write_address           (x_write_address),
      .x_write_data              (x_write_data),
      .x_write_mask              (x_write_mask),
      .x_window_full             (x_window_full),
      .x_slot_next               (x_slot_next),
      .correlator_queue_valid    (correlator_queue_valid),
      .correlator_queue_detection(correlator_queue_detection),
      .held_valid                (held_valid),
      .held_tag                  (held_tag)
  );

  // ==========================================================================
  // Window arrays
  // ==========================================================================
  // Items of a carrier one clock apart read a word in the clock of its
  // write-back
  svk_ram_1r1w #(
      .DEPTH (WINDOWS),
      .WIDTH (Z_WORD_WIDTH),
      .BYPASS(1'b1)
  ) u_z_array (
      .clk          (clk),
      .write_enable (z_write_enable),
      .write_address(z_write_address),
      .write_data   (z_write_data),
      .read_enable  (z_read_enable),
      .read_address (z_read_address),
      .read_data    (z_read_data)
  );

  logic                                         window_read_enable;
  svk_burst_window_address_t                    window_read_address;
  svk_burst_window_t                            window_read_data;
  address_t                                     x_read_address;
  logic                      [X_WORD_WIDTH-1:0] x_read_data;

  assign x_read_address = address_t'({
    carrier_index(window_read_address.carrier), window_read_address.on_time
  });

  svk_ram_1r1w_mask #(
      .DEPTH(WINDOWS),
      .WIDTH(X_WORD_WIDTH)
  ) u_x_array (
      .clk          (clk),
      .write_enable (x_write_enable),
      .write_address(x_write_address),
      .write_data   (x_write_data),
      .write_mask   (x_write_mask),
      .read_enable  (window_read_enable),
      .read_address (x_read_address),
      .read_data    (x_read_data)
  );

  // Slots not written since the window was cleared read as zero
  logic                 read_full;
  logic [SLOT_BITS-1:0] read_slot_next;

  always_ff @(posedge clk) begin
    if (window_read_enable) begin
      read_full      <= x_window_full[x_read_address];
      read_slot_next <= x_slot_next[x_read_address];
    end
  end

  always_comb begin
    window_read_data = svk_burst_window_t'(x_read_data);
    for (int slot = 0; slot < WINDOW_VALUES; slot++) begin
      if (!read_full && (SLOT_BITS'(slot) >= read_slot_next)) begin
        window_read_data[slot] = '0;
      end
    end
  end

  // ==========================================================================
  // Queue and estimator
  // ==========================================================================
  logic                                    detection_valid;
  svk_burst_detection_t                    detection;
  logic                 [NUM_CARRIERS-1:0] queue_pending;
  svk_epoch_t           [NUM_CARRIERS-1:0] queue_epoch;
  logic                 [NUM_CARRIERS-1:0] estimator_busy;

  svk_burst_queue #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_queue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_config               (regs_config),
      .regs_restart              (regs_restart),
      .correlator_queue_valid    (correlator_queue_valid),
      .correlator_queue_detection(correlator_queue_detection),
      .detection_valid           (detection_valid),
      .detection                 (detection),
      .queue_pending             (queue_pending),
      .queue_epoch               (queue_epoch)
  );

  svk_burst_estimator #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_estimator (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_config            (regs_config),
      .regs_state             (regs_state),
      .detection_valid        (detection_valid),
      .detection              (detection),
      .window_read_enable     (window_read_enable),
      .window_read_address    (window_read_address),
      .window_read_data       (window_read_data),
      .burst_timing_valid     (burst_timing_valid),
      .burst_timing_item      (burst_timing_item),
      .burst_regs_status_valid(burst_regs_status_valid),
      .burst_regs_status      (burst_regs_status),
      .estimator_busy         (estimator_busy)
  );

  // ==========================================================================
  // Idle
  // ==========================================================================
  // After a restart the estimator can hold a detection of the old epoch beside
  // one of the new, so whatever it holds at the restart is taken as stale
  // until the carrier has left it.
  logic [NUM_CARRIERS-1:0] issued_last;
  logic [NUM_CARRIERS-1:0] estimator_holds;
  logic [NUM_CARRIERS-1:0] estimator_stale;
  logic [NUM_CARRIERS-1:0] idle_next;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      estimator_holds[carrier] = estimator_busy[carrier] || issued_last[carrier] ||
          (detection_valid && (carrier_index(detection.tag.carrier) == index_t'(carrier)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_last     <= '0;
      estimator_stale <= '0;
    end else begin
      issued_last <= '0;
      if (detection_valid) begin
        issued_last[carrier_index(detection.tag.carrier)] <= 1'b1;
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          estimator_stale[carrier] <= estimator_holds[carrier];
        end else if (!estimator_holds[carrier]) begin
          estimator_stale[carrier] <= 1'b0;
        end
      end
    end
  end

  // Idle is registered, and the registers ignore it in the restart clock and
  // the one after
  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      svk_epoch_t epoch;
      epoch              = regs_state[carrier].epoch;
      idle_next[carrier] = 1'b1;
      for (int stage = 0; stage < HELD_STAGES; stage++) begin
        if (held_valid[stage] && (carrier_index(
                held_tag[stage].carrier
            ) == index_t'(carrier)) && (held_tag[stage].epoch != epoch)) begin
          idle_next[carrier] = 1'b0;
        end
      end
      if (correlator_queue_valid && (carrier_index(
              correlator_queue_detection.tag.carrier
          ) == index_t'(carrier)) && (correlator_queue_detection.tag.epoch != epoch)) begin
        idle_next[carrier] = 1'b0;
      end
      if (queue_pending[carrier] && (queue_epoch[carrier] != epoch)) begin
        idle_next[carrier] = 1'b0;
      end
      if (detection_valid && (carrier_index(
              detection.tag.carrier
          ) == index_t'(carrier)) && (detection.tag.epoch != epoch)) begin
        idle_next[carrier] = 1'b0;
      end
      if (estimator_stale[carrier] || (regs_restart[carrier] && estimator_holds[carrier])) begin
        idle_next[carrier] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_regs_idle <= '1;
    end else begin
      burst_regs_idle <= idle_next;
    end
  end

endmodule
