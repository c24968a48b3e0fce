// ============================================================================
// svk_acq.sv : acquisition engine, shared by all carriers
// ============================================================================

module svk_acq
  import svk_pkg::*;
  import svk_acq_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input  logic                [NUM_CARRIERS-1:0] regs_restart,
    input  logic                [NUM_CARRIERS-1:0] regs_acq_request,
    input  logic                [NUM_CARRIERS-1:0] carrier_acq_request,
    input  logic                [NUM_CARRIERS-1:0] carrier_acq_request_parity,
    input  logic                [NUM_CARRIERS-1:0] resolver_acq_request,
    input  logic                [NUM_CARRIERS-1:0] resolver_acq_request_parity,
    input  logic                [NUM_CARRIERS-1:0] carrier_acq_preloaded,
    input  logic                                   timing_carrier_valid,
    input  logic                                   timing_carrier_ready,
    input  svk_interp_item_t                       timing_carrier_item,
    output logic                                   acq_carrier_valid,
    output svk_preload_item_t                      acq_carrier_item,
    output logic                                   acq_regs_result_valid,
    output svk_acq_result_t                        acq_regs_result,
    output logic                                   acq_regs_busy,
    output svk_carrier_t                           acq_regs_carrier,
    output logic                [NUM_CARRIERS-1:0] acq_regs_idle
);

  typedef logic signed [BIN_WIDTH-1:0] bin_t;

  localparam bin_t FOLD_BIN = bin_t'(FFT_POINTS);
  localparam bin_t MARGIN_BIN = bin_t'(FOLD_MARGIN);

  // Requests and arbitration
  logic               [    NUM_CARRIERS-1:0] enabled;
  logic               [    NUM_CARRIERS-1:0] serving;
  logic               [    NUM_CARRIERS-1:0] acq_request;
  logic               [    NUM_CARRIERS-1:0] outstanding;
  logic               [    NUM_CARRIERS-1:0] delivered;
  logic               [    NUM_CARRIERS-1:0] pending_q;
  logic               [    NUM_CARRIERS-1:0] preloading_q;
  logic               [    NUM_CARRIERS-1:0] preload_parity_q;
  logic               [    NUM_CARRIERS-1:0] carrier_request_current;
  logic               [    NUM_CARRIERS-1:0] resolver_request_current;
  logic               [    NUM_CARRIERS-1:0] eligible;
  logic               [    NUM_CARRIERS-1:0] eligible_after;
  logic               [    NUM_CARRIERS-1:0] grant;
  logic                                      grant_valid;
  svk_carrier_t                              grant_carrier;
  svk_carrier_t                              last_carrier_q;

  // Job
  logic                                      job_active_q;
  svk_tag_t                                  job_tag_q;
  logic                                      job_fourth_power_q;
  logic                                      job_eighth_power_q;
  logic               [    FRAMES_WIDTH-1:0] job_frames_q;
  svk_carrier_state_t                        job_state;
  logic                                      job_abort;
  svk_modulation_e                           grant_modulation;
  logic               [    FRAMES_WIDTH-1:0] grant_frames_field;
  logic               [    SETTLE_WIDTH-1:0] grant_settle;
  svk_epoch_t                                grant_epoch;
  logic               [    FRAMES_WIDTH-1:0] grant_frames;

  // Collection and pass
  logic                                      timing_acq_valid;
  logic                                      frame_done;
  logic                                      frame_first;
  logic                                      frame_last;
  logic               [BLOCK_SHIFT_BITS-1:0] frame_shift;
  logic               [     MOMENT_BITS-1:0] frame_moment;
  logic                                      frame_read_enable;
  logic               [        FFT_BITS-1:0] frame_read_address;
  frame_word_t                               frame_read_data;
  logic                                      peak_valid;
  logic               [        FFT_BITS-1:0] peak_position;
  logic                                      peak_sign_positive;
  logic                                      peak_sign_negative;

  // Result
  logic               [        FFT_BITS-1:0] peak_bin;
  bin_t                                      signed_bin;
  bin_t                                      result_bin;
  logic               [     PHASE_WIDTH-1:0] result_frequency;
  logic                                      result_valid;
  logic                                      result_valid_q;
  svk_tag_t                                  result_tag_q;
  bin_t                                      result_bin_q;
  logic               [     PHASE_WIDTH-1:0] result_frequency_q;

  // ==========================================================================
  // Job state of the carrier in service
  // ==========================================================================
  always_comb begin
    job_state = '0;
    // A burst carrier never has a job, so a request left pending from before
    // its START is dropped with the new active set
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      enabled[c] = regs_state[c].enable && !regs_config[c].burst_mode;
      serving[c] = job_active_q & (job_tag_q.carrier == CARRIER_BITS'(c));
      if (serving[c]) begin
        job_state = regs_state[c];
      end
    end
  end

  // A job ends as soon as its carrier restarts or is disabled, so the engine
  // never waits for symbols that will not come.
  assign job_abort = job_active_q & (~job_state.enable | (job_state.epoch != job_tag_q.epoch));

  // ==========================================================================
  // Requests, one outstanding per carrier
  // ==========================================================================
  // A carrier's request stays outstanding while pending, in service, and until
  // carrier recovery applies its preload. Requests raised meanwhile come from
  // symbols decided on the old frequency, so they are merged into it.
  // Symbols issued before the preload can still raise requests after it, so a
  // request whose preload parity is not the carrier's own is ignored.
  assign carrier_request_current  = carrier_acq_request & ~(carrier_acq_request_parity ^ preload_parity_q);
  assign resolver_request_current = resolver_acq_request &
                                    ~(resolver_acq_request_parity ^ preload_parity_q);
  assign acq_request = regs_acq_request | carrier_request_current | resolver_request_current;
  assign outstanding = pending_q | serving | preloading_q;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      delivered[c] = result_valid & serving[c];
    end
  end

  // A restart of an enabled carrier counts as a request and withdraws an
  // undelivered preload, whose tag is stale from then on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= '0;
      preloading_q <= '0;
    end else begin
      pending_q <= enabled & ~grant & (pending_q | (acq_request & ~outstanding) | regs_restart);
      preloading_q <= enabled & ~regs_restart & ~carrier_acq_preloaded & (preloading_q | delivered);
    end
  end

  // Preloads applied since the restart, modulo 2, as carrier recovery counts them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_parity_q <= '0;
    end else begin
      preload_parity_q <= ~regs_restart & (preload_parity_q ^ carrier_acq_preloaded);
    end
  end

  // ==========================================================================
  // Round-robin grant, starting after the last carrier served
  // ==========================================================================
  assign eligible = pending_q & enabled;

  always_comb begin
    eligible_after = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      eligible_after[c] = eligible[c] & (CARRIER_BITS'(c) > last_carrier_q);
    end
  end

  always_comb begin
    grant_carrier = '0;
    for (int c = NUM_CARRIERS - 1; c >= 0; c--) begin
      if (eligible[c]) begin
        grant_carrier = CARRIER_BITS'(c);
      end
    end
    if (eligible_after != '0) begin
      for (int c = NUM_CARRIERS - 1; c >= 0; c--) begin
        if (eligible_after[c]) begin
          grant_carrier = CARRIER_BITS'(c);
        end
      end
    end
  end

  assign grant_valid = ~job_active_q & (eligible != '0);

  always_comb begin
    grant              = '0;
    grant_modulation   = MOD_BPSK;
    grant_frames_field = '0;
    grant_settle       = '0;
    grant_epoch        = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (grant_carrier == CARRIER_BITS'(c)) begin
        grant[c]           = grant_valid;
        grant_modulation   = regs_config[c].modulation;
        grant_frames_field = regs_config[c].acq_frames;
        grant_settle       = regs_config[c].acq_settle;
        grant_epoch        = regs_state[c].epoch;
      end
    end
  end

  // Frame count outside 1 to 16 is clamped
  always_comb begin
    grant_frames = grant_frames_field;
    if (grant_frames == '0) begin
      grant_frames = FRAMES_WIDTH'(1);
    end else if (grant_frames > FRAMES_WIDTH'(MAX_ACQ_FRAMES)) begin
      grant_frames = FRAMES_WIDTH'(MAX_ACQ_FRAMES);
    end
  end

  // ==========================================================================
  // Job registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q       <= 1'b0;
      job_tag_q          <= '0;
      job_fourth_power_q <= 1'b0;
      job_eighth_power_q <= 1'b0;
      job_frames_q       <= '0;
      last_carrier_q     <= '0;
    end else if (grant_valid) begin
      job_active_q       <= 1'b1;
      job_tag_q          <= '{carrier: grant_carrier, epoch: grant_epoch};
      job_fourth_power_q <= (grant_modulation != MOD_BPSK);
      job_eighth_power_q <= (grant_modulation == MOD_8PSK);
      job_frames_q       <= grant_frames;
      last_carrier_q     <= grant_carrier;
    end else if (job_abort || result_valid) begin
      job_active_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Collection
  // ==========================================================================
  assign timing_acq_valid = timing_carrier_valid & timing_carrier_ready;

  svk_acq_collect u_collect (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (grant_valid),
      .job_active        (job_active_q),
      .job_abort         (job_abort),
      .job_tag           (job_tag_q),
      .job_settle        (grant_settle),
      .job_frames        (job_frames_q),
      .timing_acq_valid  (timing_acq_valid),
      .timing_acq_item   (timing_carrier_item),
      .frame_done        (frame_done),
      .frame_first       (frame_first),
      .frame_last        (frame_last),
      .frame_shift       (frame_shift),
      .frame_moment      (frame_moment),
      .frame_read_enable (frame_read_enable),
      .frame_read_address(frame_read_address),
      .frame_read_data   (frame_read_data)
  );

  // ==========================================================================
  // Transform, accumulation and peak
  // ==========================================================================
  svk_acq_pass u_pass (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_abort         (job_abort),
      .job_fourth_power  (job_fourth_power_q),
      .job_eighth_power  (job_eighth_power_q),
      .frame_done        (frame_done),
      .frame_first       (frame_first),
      .frame_last        (frame_last),
      .frame_shift       (frame_shift),
      .frame_moment      (frame_moment),
      .frame_read_enable (frame_read_enable),
      .frame_read_address(frame_read_address),
      .frame_read_data   (frame_read_data),
      .peak_valid        (peak_valid),
      .peak_position     (peak_position),
      .peak_sign_positive(peak_sign_positive),
      .peak_sign_negative(peak_sign_negative)
  );

  // ==========================================================================
  // Fold sign and preload word
  // ==========================================================================
  // Near the fold the sign of the mid to on-time correlation picks the alias.
  // 8PSK takes it from the fourth powers and steps bins of 2^19.
  always_comb begin
    for (int bit_index = 0; bit_index < FFT_BITS; bit_index++) begin
      peak_bin[bit_index] = peak_position[FFT_BITS-1-bit_index];
    end
    signed_bin = bin_t'($signed(peak_bin));
    result_bin = signed_bin;
    if (signed_bin >= MARGIN_BIN && peak_sign_negative) begin
      result_bin = signed_bin - FOLD_BIN;
    end else if (signed_bin <= -MARGIN_BIN && peak_sign_positive) begin
      result_bin = signed_bin + FOLD_BIN;
    end
    if (job_eighth_power_q) begin
      result_frequency = PHASE_WIDTH'(result_bin) << 19;
    end else if (job_fourth_power_q) begin
      result_frequency = PHASE_WIDTH'(result_bin) << 20;
    end else begin
      result_frequency = PHASE_WIDTH'(result_bin) << 21;
    end
  end

  assign result_valid = peak_valid & ~job_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      result_tag_q       <= job_tag_q;
      result_bin_q       <= result_bin;
      result_frequency_q <= result_frequency;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign acq_carrier_valid          = result_valid_q;
  assign acq_carrier_item.tag       = result_tag_q;
  assign acq_carrier_item.frequency = result_frequency_q;
  assign acq_regs_result_valid      = result_valid_q;
  assign acq_regs_result.carrier    = result_tag_q.carrier;
  assign acq_regs_result.bin        = result_bin_q;
  assign acq_regs_result.frequency  = result_frequency_q;
  assign acq_regs_busy              = job_active_q;
  assign acq_regs_carrier           = job_tag_q.carrier;

  // Idle is registered to keep regs_state off a path to an output. The registers
  // ignore it in the restart clock and the next, which covers the clock of delay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_regs_idle <= '1;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        acq_regs_idle[c] <= ~(serving[c] & (regs_state[c].epoch != job_tag_q.epoch));
      end
    end
  end

endmodule
