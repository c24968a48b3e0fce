// ============================================================================
// svk_filter_engine.sv : shared multirate filter engine
// ============================================================================

module svk_filter_engine
  import svk_pkg::*;
  import svk_engine_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input  logic                [NUM_CARRIERS-1:0] regs_restart,
    input  logic                [NUM_CARRIERS-1:0] tuner_engine_valid,
    input  svk_sample_t         [NUM_CARRIERS-1:0] tuner_engine_sample,
    input  logic                                   regs_engine_coef_valid,
    input  svk_coef_address_t                      regs_engine_coef_address,
    input  logic                [  COEF_WIDTH-1:0] regs_engine_coef_data,
    input  logic                                   regs_engine_norm_valid,
    input  svk_carrier_t                           regs_engine_norm_carrier,
    output logic                                   engine_regs_norm_valid,
    output svk_carrier_t                           engine_regs_norm_carrier,
    output logic                                   engine_regs_norm_error,
    output logic                [NUM_CARRIERS-1:0] engine_regs_overrun,
    output logic                                   engine_timing_valid,
    input  logic                                   engine_timing_ready,
    output svk_mf_item_t                           engine_timing_item,
    output logic                [NUM_CARRIERS-1:0] engine_regs_idle
);

  localparam int unsigned LANES = (NUM_CARRIERS > 1) ? 2 : 1;
  localparam int unsigned LANE0_CARRIERS = (NUM_CARRIERS + 1) / 2;
  localparam int unsigned LANE1_CARRIERS = NUM_CARRIERS / 2;

  // ==========================================================================
  // Per-carrier fields
  // ==========================================================================
  logic             [NUM_CARRIERS-1:0][1:0] halfband_count;
  svk_output_gain_t [NUM_CARRIERS-1:0]      output_gain;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_field
    assign halfband_count[carrier] = regs_config[carrier].halfband_count;
    assign output_gain[carrier] = '{
            exponent: regs_config[carrier].output_exponent,
            mantissa: regs_config[carrier].output_gain
        };
  end

  // ==========================================================================
  // Input FIFOs
  // ==========================================================================
  logic                   [NUM_CARRIERS-1:0] input_lane_valid;
  logic                   [NUM_CARRIERS-1:0] lane_input_ready;
  svk_engine_input_item_t [NUM_CARRIERS-1:0] input_lane_item;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_input
    svk_engine_input u_input (
        .clk                (clk),
        .rst_n              (rst_n),
        .regs_state         (regs_state[carrier]),
        .regs_restart       (regs_restart[carrier]),
        .regs_halfband_count(halfband_count[carrier]),
        .tuner_input_valid  (tuner_engine_valid[carrier]),
        .tuner_input_sample (tuner_engine_sample[carrier]),
        .input_lane_valid   (input_lane_valid[carrier]),
        .lane_input_ready   (lane_input_ready[carrier]),
        .input_lane_item    (input_lane_item[carrier]),
        .input_regs_overrun (engine_regs_overrun[carrier])
    );
  end

  // ==========================================================================
  // Coefficient writes
  // ==========================================================================
  // The write port is registered once for each lane, so the unit inputs drive
  // only these flops and each copy drives the RAMs of one lane. The copies
  // carry the keep attribute to stop synthesis from merging them.
  localparam int unsigned COEF_COPIES = LANES + 1;
  localparam int unsigned MATCHED_COPY = LANES;

  typedef struct packed {
    logic                  valid;
    svk_coef_address_t     address;
    logic [COEF_WIDTH-1:0] data;
  } coef_write_t;

  coef_write_t [COEF_COPIES-1:0] coef_write;
  logic                          matched_coef_valid;

  for (genvar copy = 0; copy < COEF_COPIES; copy++) begin : g_coef_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        coef_write[copy] <= '0;
      end else begin
        coef_write[copy].valid   <= regs_engine_coef_valid;
        coef_write[copy].address <= regs_engine_coef_address;
        coef_write[copy].data    <= regs_engine_coef_data;
      end
    end
  end

  assign matched_coef_valid = coef_write[MATCHED_COPY].valid &&
      (32'(coef_write[MATCHED_COPY].address.carrier) < NUM_CARRIERS) &&
      (coef_write[MATCHED_COPY].address.bank == BANK_MATCHED) &&
      (32'(coef_write[MATCHED_COPY].address.index) < MATCHED_SLOTS);

  // ==========================================================================
  // Norm measurement
  // ==========================================================================
  // Lane 1 is absent in a one-carrier build
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [           1:0] norm_lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          norm_urgent;
  logic         [           1:0] lane_norm_ready;
  logic                          matched_norm_ready;
  svk_carrier_t                  norm_lane_carrier;
  logic         [STAGE_BITS-1:0] norm_lane_stage;
  logic                          norm_matched_valid;
  svk_carrier_t                  norm_matched_carrier;
  logic         [           1:0] lane_norm_valid;
  logic         [           1:0] lane_norm_over;
  logic                          matched_norm_valid;
  logic                          matched_norm_over;

  svk_engine_norm #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_norm (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_halfband_count     (halfband_count),
      .regs_engine_norm_valid  (regs_engine_norm_valid),
      .regs_engine_norm_carrier(regs_engine_norm_carrier),
      .norm_lane_valid         (norm_lane_valid),
      .norm_urgent             (norm_urgent),
      .norm_lane_carrier       (norm_lane_carrier),
      .norm_lane_stage         (norm_lane_stage),
      .norm_matched_valid      (norm_matched_valid),
      .norm_matched_carrier    (norm_matched_carrier),
      .lane_norm_ready         (lane_norm_ready),
      .matched_norm_ready      (matched_norm_ready),
      .lane_norm_valid         (lane_norm_valid),
      .lane_norm_over          (lane_norm_over),
      .matched_norm_valid      (matched_norm_valid),
      .matched_norm_over       (matched_norm_over),
      .engine_regs_norm_valid  (engine_regs_norm_valid),
      .engine_regs_norm_carrier(engine_regs_norm_carrier),
      .engine_regs_norm_error  (engine_regs_norm_error)
  );

  // ==========================================================================
  // Prefilter lanes, even carriers on lane 0 and odd carriers on lane 1
  // ==========================================================================
  logic                   [1:0] lane_matched_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   [1:0] matched_lane_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  svk_engine_stage_item_t [1:0] lane_matched_item;
  logic                   [1:0] lane_idle_issue_valid;
  svk_carrier_t           [1:0] lane_idle_issue_carrier;
  logic                   [1:0] lane_idle_retire_valid;
  svk_tag_t               [1:0] lane_idle_retire_tag;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    localparam int unsigned LANE_CARRIERS = (lane == 0) ? LANE0_CARRIERS : LANE1_CARRIERS;

    if (lane < LANES) begin : g_present
      svk_carrier_state_t     [LANE_CARRIERS-1:0]      lane_state;
      logic                   [LANE_CARRIERS-1:0]      lane_restart;
      logic                   [LANE_CARRIERS-1:0][1:0] lane_halfband_count;
      logic                   [LANE_CARRIERS-1:0]      lane_valid;
      logic                   [LANE_CARRIERS-1:0]      lane_ready;
      svk_engine_input_item_t [LANE_CARRIERS-1:0]      lane_item;
      logic                                            lane_coef_valid;

      assign lane_coef_valid = coef_write[lane].valid &&
          (32'(coef_write[lane].address.carrier) < NUM_CARRIERS) &&
          (coef_write[lane].address.carrier[0] == 1'(lane)) &&
          (coef_write[lane].address.bank <= BANK_COMPENSATOR) &&
          (32'(coef_write[lane].address.index) < PREFILTER_SLOTS);

      for (genvar index = 0; index < LANE_CARRIERS; index++) begin : g_carrier
        assign lane_state[index]              = regs_state[2*index+lane];
        assign lane_restart[index]            = regs_restart[2*index+lane];
        assign lane_halfband_count[index]     = halfband_count[2*index+lane];
        assign lane_valid[index]              = input_lane_valid[2*index+lane];
        assign lane_item[index]               = input_lane_item[2*index+lane];
        assign lane_input_ready[2*index+lane] = lane_ready[index];
      end

      svk_engine_prefilter_lane #(
          .LANE         (lane),
          .LANE_CARRIERS(LANE_CARRIERS)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .regs_state(lane_state),
          .regs_restart(lane_restart),
          .regs_halfband_count(lane_halfband_count),
          .input_lane_valid(lane_valid),
          .lane_input_ready(lane_ready),
          .input_lane_item(lane_item),
          .coef_write_valid(lane_coef_valid),
          .coef_write_carrier(coef_write[lane].address.carrier >> 1),
          .coef_write_stage(coef_write[lane].address.bank[STAGE_BITS-1:0]),
          .coef_write_slot(coef_write[lane].address.index[2:0]),
          .coef_write_data(coef_write[lane].data),
          .norm_lane_valid(norm_lane_valid[lane]),
          .norm_lane_urgent(norm_urgent),
          .lane_norm_ready(lane_norm_ready[lane]),
          .norm_lane_carrier(norm_lane_carrier),
          .norm_lane_stage(norm_lane_stage),
          .lane_norm_valid(lane_norm_valid[lane]),
          .lane_norm_over(lane_norm_over[lane]),
          .lane_matched_valid(lane_matched_valid[lane]),
          .matched_lane_ready(matched_lane_ready[lane]),
          .lane_matched_item(lane_matched_item[lane]),
          .lane_idle_issue_valid(lane_idle_issue_valid[lane]),
          .lane_idle_issue_carrier(lane_idle_issue_carrier[lane]),
          .lane_idle_retire_valid(lane_idle_retire_valid[lane]),
          .lane_idle_retire_tag(lane_idle_retire_tag[lane])
      );
    end else begin : g_absent
      assign lane_norm_valid[lane]         = 1'b0;
      assign lane_norm_ready[lane]         = 1'b0;
      assign lane_norm_over[lane]          = 1'b0;
      assign lane_matched_valid[lane]      = 1'b0;
      assign lane_matched_item[lane]       = '0;
      assign lane_idle_issue_valid[lane]   = 1'b0;
      assign lane_idle_issue_carrier[lane] = '0;
      assign lane_idle_retire_valid[lane]  = 1'b0;
      assign lane_idle_retire_tag[lane]    = '0;
    end
  end

  // ==========================================================================
  // Matched filter and output gain
  // ==========================================================================
  logic     matched_idle_drop_valid;
  svk_tag_t matched_idle_drop_tag;
  logic     matched_idle_retire_valid;
  svk_tag_t matched_idle_retire_tag;
  logic     matched_idle_output_valid;
  svk_tag_t matched_idle_output_tag;

  svk_engine_matched_lane #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_matched (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_state               (regs_state),
      .regs_restart             (regs_restart),
      .regs_output_gain         (output_gain),
      .lane_matched_valid       (lane_matched_valid),
      .matched_lane_ready       (matched_lane_ready),
      .lane_matched_item        (lane_matched_item),
      .coef_write_valid         (matched_coef_valid),
      .coef_write_carrier       (coef_write[MATCHED_COPY].address.carrier),
      .coef_write_slot          (coef_write[MATCHED_COPY].address.index),
      .coef_write_data          (coef_write[MATCHED_COPY].data),
      .norm_matched_valid       (norm_matched_valid),
      .norm_matched_urgent      (norm_urgent),
      .matched_norm_ready       (matched_norm_ready),
      .norm_matched_carrier     (norm_matched_carrier),
      .matched_norm_valid       (matched_norm_valid),
      .matched_norm_over        (matched_norm_over),
      .engine_timing_valid      (engine_timing_valid),
      .engine_timing_ready      (engine_timing_ready),
      .engine_timing_item       (engine_timing_item),
      .matched_idle_drop_valid  (matched_idle_drop_valid),
      .matched_idle_drop_tag    (matched_idle_drop_tag),
      .matched_idle_retire_valid(matched_idle_retire_valid),
      .matched_idle_retire_tag  (matched_idle_retire_tag),
      .matched_idle_output_valid(matched_idle_output_valid),
      .matched_idle_output_tag  (matched_idle_output_tag)
  );

  // ==========================================================================
  // Idle report
  // ==========================================================================
  svk_engine_idle #(
      .NUM_CARRIERS  (NUM_CARRIERS),
      .ISSUE_SOURCES (2),
      .RETIRE_SOURCES(5)
  ) u_idle (
      .clk(clk),
      .rst_n(rst_n),
      .regs_state(regs_state),
      .regs_restart(regs_restart),
      .issue_valid(lane_idle_issue_valid),
      .issue_carrier(lane_idle_issue_carrier),
      .retire_valid({
        matched_idle_output_valid,
        matched_idle_retire_valid,
        matched_idle_drop_valid,
        lane_idle_retire_valid
      }),
      .retire_tag({
        matched_idle_output_tag,
        matched_idle_retire_tag,
        matched_idle_drop_tag,
        lane_idle_retire_tag
      }),
      .engine_regs_idle(engine_regs_idle)
  );

endmodule
