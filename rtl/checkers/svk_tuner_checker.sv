// ============================================================================
// svk_tuner_checker.sv : tuner output and configuration assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_tuner_checker
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned LATENCY      = 23
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   tuner_started,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] regs_restart,
    input logic                                   adc_valid,
    input logic                [NUM_CARRIERS-1:0] tuner_engine_valid,
    input svk_sample_t         [NUM_CARRIERS-1:0] tuner_engine_sample
);

  localparam int unsigned COUNT_WIDTH = CIC_RATIO_WIDTH + 1;

  // Samples accepted by each channel, delayed to the clock of their output
  logic [NUM_CARRIERS-1:0] accepted;
  logic [NUM_CARRIERS-1:0] accepted_delay[LATENCY];

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_accepted
    assign accepted[carrier] = adc_valid & regs_state[carrier].enable & ~regs_restart[carrier]
                             & tuner_started;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        accepted_delay[stage] <= '0;
      end
    end else begin
      accepted_delay[0] <= accepted;
      for (int stage = 1; stage < LATENCY; stage++) begin
        accepted_delay[stage] <= accepted_delay[stage-1];
      end
    end
  end

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    logic                   carrier_stop;
    logic [      LATENCY:0] stop_window;
    logic                   window_clean;
    logic [COUNT_WIDTH-1:0] pending_count;
    logic [COUNT_WIDTH-1:0] ratio;
    logic [COUNT_WIDTH-1:0] ratio_before;
    logic [COUNT_WIDTH-1:0] ratio_of_output;

    assign carrier_stop = regs_restart[carrier] | ~regs_state[carrier].enable | ~tuner_started;
    assign ratio        = COUNT_WIDTH'(regs_config[carrier].cic_ratio);

    // Any stop in the last LATENCY clocks or now
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stop_window[LATENCY:1] <= '1;
      end else begin
        stop_window[LATENCY:1] <= stop_window[LATENCY-1:0];
      end
    end

    assign stop_window[0] = carrier_stop;
    assign window_clean   = ~|stop_window;

    // Accepted samples since the last output, counted at the output clock.
    // Restart of the count follows the stop, delayed like the samples.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_count <= '0;
      end else if (stop_window[LATENCY]) begin
        pending_count <= '0;
      end else if (tuner_engine_valid[carrier]) begin
        pending_count <= '0;
      end else if (accepted_delay[LATENCY-1][carrier]) begin
        pending_count <= pending_count + 1'b1;
      end
    end

    // Legal ratio while the carrier runs
    a_ratio_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_state[carrier].enable |->
        (regs_config[carrier].cic_ratio >= CIC_RATIO_WIDTH'(MIN_CIC_RATIO)) &&
        (regs_config[carrier].cic_ratio <= CIC_RATIO_WIDTH'(MAX_CIC_RATIO)));

    // Nothing leaves a channel in the clock after a stop
    a_no_output_when_stopped :
    assert property (@(posedge clk) disable iff (!rst_n)
      stop_window[1] |-> !tuner_engine_valid[carrier]);

    // The output is never emitted in two adjacent clocks
    a_output_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
      tuner_engine_valid[carrier] |=> !tuner_engine_valid[carrier]);

    // An output leaving in a restart clock belongs to the run before, whose
    // ratio the parameter set held in the clock before
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ratio_before <= '0;
      end else begin
        ratio_before <= ratio;
      end
    end

    assign ratio_of_output = carrier_stop ? ratio_before : ratio;

    // Exactly R accepted samples stand behind every output
    a_output_ratio :
    assert property (@(posedge clk) disable iff (!rst_n)
      tuner_engine_valid[carrier] |->
        (pending_count + COUNT_WIDTH'(accepted_delay[LATENCY-1][carrier]) == ratio_of_output));

    // Every R-th accepted sample of an undisturbed run produces an output
    a_output_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
      (window_clean && (pending_count + COUNT_WIDTH'(accepted_delay[LATENCY-1][carrier]) == ratio))
        |-> tuner_engine_valid[carrier]);

    a_output_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      tuner_engine_valid[carrier] |-> !$isunknown(
        tuner_engine_sample[carrier]
    ));
  end

endmodule

bind svk_tuner svk_tuner_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .LATENCY     (LATENCY)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .tuner_started      (tuner_started),
    .regs_config        (regs_config),
    .regs_state         (regs_state),
    .regs_restart       (regs_restart),
    .adc_valid          (adc_valid),
    .tuner_engine_valid (tuner_engine_valid),
    .tuner_engine_sample(tuner_engine_sample)
);
