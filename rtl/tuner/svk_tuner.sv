// ============================================================================
// svk_tuner.sv : wideband tuner, one NCO, mixer and CIC per carrier
// ============================================================================

module svk_tuner
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned INPUT_WIDTH  = 14
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input  logic                [NUM_CARRIERS-1:0] regs_restart,
    input  logic                                   adc_valid,
    input  logic signed         [ INPUT_WIDTH-1:0] adc_i,
    input  logic signed         [ INPUT_WIDTH-1:0] adc_q,
    output logic                [NUM_CARRIERS-1:0] tuner_engine_valid,
    output svk_sample_t         [NUM_CARRIERS-1:0] tuner_engine_sample
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // Clocks from input register to mixer, matching the NCO pipeline
  localparam int unsigned DATA_STAGES = 7;
  // Clocks from an accepted sample to the output it completes
  /* verilator lint_off UNUSEDPARAM */
  // Read by the bound checker only
  localparam int unsigned LATENCY = 23;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic signed [INPUT_WIDTH-1:0] data_t;

  // ==========================================================================
  // Channel control
  // ==========================================================================
  // Every channel is cleared in the first clock after reset, so no state
  // depends on its value at power-up.
  logic                    tuner_started;
  logic [NUM_CARRIERS-1:0] channel_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tuner_started <= 1'b0;
    end else begin
      tuner_started <= 1'b1;
    end
  end

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_clear
    assign channel_clear[carrier] = regs_restart[carrier] | ~regs_state[carrier].enable
                                  | ~tuner_started;
  end

  // ==========================================================================
  // Input data, shared by every channel
  // ==========================================================================
  logic  [DATA_STAGES-1:1] data_valid;
  data_t [  DATA_STAGES:1] data_i;
  data_t [  DATA_STAGES:1] data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= '0;
    end else begin
      data_valid <= {data_valid[DATA_STAGES-2:1], adc_valid};
    end
  end

  // The channels align the input to 16 bits after the mixer products
  always_ff @(posedge clk) begin
    if (adc_valid) begin
      data_i[1] <= adc_i;
      data_q[1] <= adc_q;
    end
  end

  for (genvar stage = 2; stage <= DATA_STAGES; stage++) begin : g_data_delay
    always_ff @(posedge clk) begin
      if (data_valid[stage-1]) begin
        data_i[stage] <= data_i[stage-1];
        data_q[stage] <= data_q[stage-1];
      end
    end
  end

  // ==========================================================================
  // Channels
  // ==========================================================================
  logic [NUM_CARRIERS-1:0] channel_valid;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_channel
    svk_tuner_channel #(
        .INPUT_WIDTH(INPUT_WIDTH)
    ) u_channel (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (channel_clear[carrier]),
        .adc_valid    (adc_valid),
        .nco_word     (regs_config[carrier].nco_word),
        .cic_ratio    (regs_config[carrier].cic_ratio),
        .data_i_s7    (data_i[DATA_STAGES]),
        .data_q_s7    (data_q[DATA_STAGES]),
        .output_valid (channel_valid[carrier]),
        .output_sample(tuner_engine_sample[carrier])
    );
  end

  // The engine input drops the sample leaving in a restart or disabled clock,
  // so the output carries no gate from regs_restart and no input-to-output path
  assign tuner_engine_valid = channel_valid;

endmodule
