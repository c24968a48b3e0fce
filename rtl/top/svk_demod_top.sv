// ============================================================================
// svk_demod_top.sv : 16-carrier receiver top level
// ============================================================================

module svk_demod_top
  import svk_pkg::*;
#(
  parameter int unsigned NUM_CARRIERS = 16,
  parameter int unsigned INPUT_WIDTH  = 14,
  parameter int unsigned SOFT_WIDTH   = 4
) (
  input  logic                          clk,
  input  logic                          rst_n,

  // ADC stream
  input  logic                          adc_valid,
  input  logic signed [INPUT_WIDTH-1:0] adc_i,
  input  logic signed [INPUT_WIDTH-1:0] adc_q,

  // APB4 slave
  input  logic                          apb_psel,
  input  logic                          apb_penable,
  input  logic                          apb_pwrite,
  input  logic [15:0]                   apb_paddr,
  input  logic [31:0]                   apb_pwdata,
  input  logic [3:0]                    apb_pstrb,
  input  logic [2:0]                    apb_pprot,
  output logic [31:0]                   apb_prdata,
  output logic                          apb_pready,
  output logic                          apb_pslverr,

  // AXI4-Stream master
  output logic                          axis_tvalid,
  input  logic                          axis_tready,
  output logic [7:0]                    axis_tdata,
  output logic                          axis_tlast,
  output logic [CARRIER_BITS-1:0]       axis_tid,
  output logic                          axis_tuser,
  input  logic [NUM_CARRIERS-1:0]       axis_carrier_ready,

  output logic                          irq
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_sync_n;

  svk_reset_sync u_reset_sync (
    .clk        (clk),
    .rst_async_n(rst_n),
    .rst_sync_n (rst_sync_n)
  );

  // ==========================================================================
  // Register file outputs
  // ==========================================================================
  svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config;
  svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state;
  logic                [NUM_CARRIERS-1:0] regs_restart;
  logic                [NUM_CARRIERS-1:0] regs_acq_request;
  logic                                   regs_engine_coef_valid;
  svk_coef_address_t                      regs_engine_coef_address;
  logic                [COEF_WIDTH-1:0]   regs_engine_coef_data;
  logic                                   regs_engine_norm_valid;
  svk_carrier_t                           regs_engine_norm_carrier;

  // ==========================================================================
  // Streams
  // ==========================================================================
  logic                [NUM_CARRIERS-1:0] tuner_engine_valid;
  svk_sample_t         [NUM_CARRIERS-1:0] tuner_engine_sample;

  logic                                   engine_timing_valid;
  logic                                   engine_timing_ready;
  svk_mf_item_t                           engine_timing_item;

  logic                                   timing_carrier_valid;
  logic                                   timing_carrier_ready;
  svk_interp_item_t                       timing_carrier_item;

  logic                                   carrier_timing_error_valid;
  svk_timing_error_item_t                 carrier_timing_error_item;

  logic                                   acq_carrier_valid;
  svk_preload_item_t                      acq_carrier_item;

  logic                                   timing_burst_valid;
  svk_burst_interp_item_t                 timing_burst_item;

  logic                                   burst_timing_valid;
  svk_burst_handoff_item_t                burst_timing_item;

  logic                                   carrier_resolver_valid;
  logic                                   carrier_resolver_ready;
  svk_soft_item_t                         carrier_resolver_item;

  logic                                   resolver_viterbi_valid;
  logic                                   resolver_viterbi_ready;
  svk_code_bit_item_t                     resolver_viterbi_item;

  logic                                   viterbi_framer_valid;
  logic                                   viterbi_framer_ready;
  svk_bit_item_t                          viterbi_framer_item;

  logic                                   framer_rs_valid;
  logic                                   framer_rs_ready;
  svk_byte_item_t                         framer_rs_item;

  logic                                   rs_output_valid;
  svk_packet_byte_t                       rs_output_item;

  // ==========================================================================
  // Feedback, status and events
  // ==========================================================================
  logic                [NUM_CARRIERS-1:0] carrier_acq_request;
  logic                [NUM_CARRIERS-1:0] carrier_acq_request_parity;
  logic                [NUM_CARRIERS-1:0] carrier_acq_preloaded;
  logic                [NUM_CARRIERS-1:0] resolver_acq_request;
  logic                [NUM_CARRIERS-1:0] resolver_acq_request_parity;
  logic                [NUM_CARRIERS-1:0] resolver_carrier_lock;
  logic                [NUM_CARRIERS-1:0] framer_resolver_flip;
  logic                [NUM_CARRIERS-1:0] timing_burst_rearm;
  logic                [NUM_CARRIERS-1:0] carrier_timing_abandon;

  logic                                   engine_regs_norm_valid;
  svk_carrier_t                           engine_regs_norm_carrier;
  logic                                   engine_regs_norm_error;
  logic                [NUM_CARRIERS-1:0] engine_regs_overrun;

  logic                                   acq_regs_result_valid;
  svk_acq_result_t                        acq_regs_result;
  logic                                   acq_regs_busy;
  svk_carrier_t                           acq_regs_carrier;

  logic                [NUM_CARRIERS-1:0] carrier_timing_lock;
  logic                [NUM_CARRIERS-1:0] carrier_regs_lock;
  logic                [NUM_CARRIERS-1:0] carrier_regs_lock_lost;
  logic [NUM_CARRIERS-1:0][31:0]          carrier_regs_mer_error;
  logic [NUM_CARRIERS-1:0][31:0]          carrier_regs_mer_signal;
  logic [NUM_CARRIERS-1:0][15:0]          carrier_regs_noise;

  logic                [NUM_CARRIERS-1:0] resolver_regs_lock;
  logic [NUM_CARRIERS-1:0][HYPOTHESIS_BITS-1:0] resolver_regs_hypothesis;
  logic                [NUM_CARRIERS-1:0] resolver_regs_slip;
  logic                [NUM_CARRIERS-1:0] resolver_regs_timeout;

  logic                [NUM_CARRIERS-1:0] framer_regs_lock;
  logic                [NUM_CARRIERS-1:0] framer_regs_sync_loss;
  logic                [NUM_CARRIERS-1:0] framer_regs_polarity_slip;
  logic                [NUM_CARRIERS-1:0] framer_regs_hunt_overflow;
  logic                [NUM_CARRIERS-1:0] framer_regs_sync_error;

  logic                                   burst_regs_status_valid;
  svk_burst_status_t                      burst_regs_status;
  svk_burst_state_e    [NUM_CARRIERS-1:0] timing_regs_burst_state;
  logic                [NUM_CARRIERS-1:0] carrier_regs_burst_abandoned;
  logic                [NUM_CARRIERS-1:0] carrier_regs_burst_confirmed;

  logic                                   rs_regs_corrected_valid;
  svk_count_event_t                       rs_regs_corrected;
  logic                [NUM_CARRIERS-1:0] rs_regs_uncorrectable;

  logic                [NUM_CARRIERS-1:0] output_regs_delivered;
  logic                [NUM_CARRIERS-1:0] output_regs_dropped;

  // purge reports after restart
  logic                [NUM_CARRIERS-1:0] engine_regs_idle;
  logic                [NUM_CARRIERS-1:0] timing_regs_idle;
  logic                [NUM_CARRIERS-1:0] acq_regs_idle;
  logic                [NUM_CARRIERS-1:0] burst_regs_idle;
  logic                [NUM_CARRIERS-1:0] carrier_regs_idle;
  logic                [NUM_CARRIERS-1:0] resolver_regs_idle;
  logic                [NUM_CARRIERS-1:0] viterbi_regs_idle;
  logic                [NUM_CARRIERS-1:0] framer_regs_idle;
  logic                [NUM_CARRIERS-1:0] rs_regs_idle;
  logic                [NUM_CARRIERS-1:0] output_regs_idle;

  // ==========================================================================
  // Register file
  // ==========================================================================
  svk_regs #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .INPUT_WIDTH (INPUT_WIDTH),
    .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_regs (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .apb_psel                 (apb_psel),
    .apb_penable              (apb_penable),
    .apb_pwrite               (apb_pwrite),
    .apb_paddr                (apb_paddr),
    .apb_pwdata               (apb_pwdata),
    .apb_pstrb                (apb_pstrb),
    .apb_pprot                (apb_pprot),
    .apb_prdata               (apb_prdata),
    .apb_pready               (apb_pready),
    .apb_pslverr              (apb_pslverr),
    .regs_config              (regs_config),
    .regs_state               (regs_state),
    .regs_restart             (regs_restart),
    .regs_acq_request         (regs_acq_request),
    .regs_engine_coef_valid   (regs_engine_coef_valid),
    .regs_engine_coef_address (regs_engine_coef_address),
    .regs_engine_coef_data    (regs_engine_coef_data),
    .regs_engine_norm_valid   (regs_engine_norm_valid),
    .regs_engine_norm_carrier (regs_engine_norm_carrier),
    .engine_regs_norm_valid   (engine_regs_norm_valid),
    .engine_regs_norm_carrier (engine_regs_norm_carrier),
    .engine_regs_norm_error   (engine_regs_norm_error),
    .engine_regs_overrun      (engine_regs_overrun),
    .acq_regs_result_valid    (acq_regs_result_valid),
    .acq_regs_result          (acq_regs_result),
    .acq_regs_busy            (acq_regs_busy),
    .acq_regs_carrier         (acq_regs_carrier),
    .carrier_regs_lock        (carrier_regs_lock),
    .carrier_regs_lock_lost   (carrier_regs_lock_lost),
    .carrier_regs_mer_error   (carrier_regs_mer_error),
    .carrier_regs_mer_signal  (carrier_regs_mer_signal),
    .carrier_regs_noise       (carrier_regs_noise),
    .resolver_regs_lock       (resolver_regs_lock),
    .resolver_regs_held       (resolver_carrier_lock),
    .resolver_regs_hypothesis (resolver_regs_hypothesis),
    .resolver_regs_slip       (resolver_regs_slip),
    .resolver_regs_timeout    (resolver_regs_timeout),
    .framer_regs_lock         (framer_regs_lock),
    .framer_regs_sync_loss    (framer_regs_sync_loss),
    .framer_regs_polarity_slip(framer_regs_polarity_slip),
    .framer_regs_hunt_overflow(framer_regs_hunt_overflow),
    .framer_regs_sync_error   (framer_regs_sync_error),
    .burst_regs_status_valid  (burst_regs_status_valid),
    .burst_regs_status        (burst_regs_status),
    .timing_regs_burst_state  (timing_regs_burst_state),
    .carrier_regs_burst_abandoned(carrier_regs_burst_abandoned),
    .carrier_regs_burst_confirmed(carrier_regs_burst_confirmed),
    .rs_regs_corrected_valid  (rs_regs_corrected_valid),
    .rs_regs_corrected        (rs_regs_corrected),
    .rs_regs_uncorrectable    (rs_regs_uncorrectable),
    .output_regs_delivered    (output_regs_delivered),
    .output_regs_dropped      (output_regs_dropped),
    .engine_regs_idle         (engine_regs_idle),
    .timing_regs_idle         (timing_regs_idle),
    .acq_regs_idle            (acq_regs_idle),
    .burst_regs_idle          (burst_regs_idle),
    .carrier_regs_idle        (carrier_regs_idle),
    .resolver_regs_idle       (resolver_regs_idle),
    .viterbi_regs_idle        (viterbi_regs_idle),
    .framer_regs_idle         (framer_regs_idle),
    .rs_regs_idle             (rs_regs_idle),
    .output_regs_idle         (output_regs_idle),
    .irq                      (irq)
  );

  // ==========================================================================
  // Tuner
  // ==========================================================================
  svk_tuner #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .INPUT_WIDTH (INPUT_WIDTH)
  ) u_tuner (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .regs_config        (regs_config),
    .regs_state         (regs_state),
    .regs_restart       (regs_restart),
    .adc_valid          (adc_valid),
    .adc_i              (adc_i),
    .adc_q              (adc_q),
    .tuner_engine_valid (tuner_engine_valid),
    .tuner_engine_sample(tuner_engine_sample)
  );

  // ==========================================================================
  // Filter engine
  // ==========================================================================
  svk_filter_engine #(
    .NUM_CARRIERS(NUM_CARRIERS)
  ) u_filter_engine (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .regs_config             (regs_config),
    .regs_state              (regs_state),
    .regs_restart            (regs_restart),
    .tuner_engine_valid      (tuner_engine_valid),
    .tuner_engine_sample     (tuner_engine_sample),
    .regs_engine_coef_valid  (regs_engine_coef_valid),
    .regs_engine_coef_address(regs_engine_coef_address),
    .regs_engine_coef_data   (regs_engine_coef_data),
    .regs_engine_norm_valid  (regs_engine_norm_valid),
    .regs_engine_norm_carrier(regs_engine_norm_carrier),
    .engine_regs_norm_valid  (engine_regs_norm_valid),
    .engine_regs_norm_carrier(engine_regs_norm_carrier),
    .engine_regs_norm_error  (engine_regs_norm_error),
    .engine_regs_overrun     (engine_regs_overrun),
    .engine_timing_valid     (engine_timing_valid),
    .engine_timing_ready     (engine_timing_ready),
    .engine_timing_item      (engine_timing_item),
    .engine_regs_idle        (engine_regs_idle)
  );

  // ==========================================================================
  // Timing recovery
  // ==========================================================================
  svk_timing #(
    .NUM_CARRIERS(NUM_CARRIERS)
  ) u_timing (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .regs_config               (regs_config),
    .regs_state                (regs_state),
    .regs_restart              (regs_restart),
    .engine_timing_valid       (engine_timing_valid),
    .engine_timing_ready       (engine_timing_ready),
    .engine_timing_item        (engine_timing_item),
    .carrier_timing_lock       (carrier_timing_lock),
    .carrier_timing_error_valid(carrier_timing_error_valid),
    .carrier_timing_error_item (carrier_timing_error_item),
    .timing_carrier_valid      (timing_carrier_valid),
    .timing_carrier_ready      (timing_carrier_ready),
    .timing_carrier_item       (timing_carrier_item),
    .timing_burst_valid        (timing_burst_valid),
    .timing_burst_item         (timing_burst_item),
    .timing_burst_rearm        (timing_burst_rearm),
    .burst_timing_valid        (burst_timing_valid),
    .burst_timing_item         (burst_timing_item),
    .carrier_timing_abandon    (carrier_timing_abandon),
    .timing_regs_burst_state   (timing_regs_burst_state),
    .timing_regs_idle          (timing_regs_idle)
  );

  // ==========================================================================
  // Burst detector
  // ==========================================================================
  svk_burst #(
    .NUM_CARRIERS(NUM_CARRIERS)
  ) u_burst (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .regs_config            (regs_config),
    .regs_state             (regs_state),
    .regs_restart           (regs_restart),
    .timing_burst_valid     (timing_burst_valid),
    .timing_burst_item      (timing_burst_item),
    .timing_burst_rearm     (timing_burst_rearm),
    .burst_timing_valid     (burst_timing_valid),
    .burst_timing_item      (burst_timing_item),
    .burst_regs_status_valid(burst_regs_status_valid),
    .burst_regs_status      (burst_regs_status),
    .burst_regs_idle        (burst_regs_idle)
  );

  // ==========================================================================
  // Acquisition
  // ==========================================================================
  svk_acq #(
    .NUM_CARRIERS(NUM_CARRIERS)
  ) u_acq (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .regs_config          (regs_config),
    .regs_state           (regs_state),
    .regs_restart         (regs_restart),
    .regs_acq_request     (regs_acq_request),
    .carrier_acq_request  (carrier_acq_request),
    .carrier_acq_request_parity(carrier_acq_request_parity),
    .resolver_acq_request (resolver_acq_request),
    .resolver_acq_request_parity(resolver_acq_request_parity),
    .carrier_acq_preloaded(carrier_acq_preloaded),
    .timing_carrier_valid (timing_carrier_valid),
    .timing_carrier_ready (timing_carrier_ready),
    .timing_carrier_item  (timing_carrier_item),
    .acq_carrier_valid    (acq_carrier_valid),
    .acq_carrier_item     (acq_carrier_item),
    .acq_regs_result_valid(acq_regs_result_valid),
    .acq_regs_result      (acq_regs_result),
    .acq_regs_busy        (acq_regs_busy),
    .acq_regs_carrier     (acq_regs_carrier),
    .acq_regs_idle        (acq_regs_idle)
  );

  // ==========================================================================
  // Carrier recovery
  // ==========================================================================
  svk_carrier #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_carrier (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .regs_config               (regs_config),
    .regs_state                (regs_state),
    .regs_restart              (regs_restart),
    .timing_carrier_valid      (timing_carrier_valid),
    .timing_carrier_ready      (timing_carrier_ready),
    .timing_carrier_item       (timing_carrier_item),
    .acq_carrier_valid         (acq_carrier_valid),
    .acq_carrier_item          (acq_carrier_item),
    .resolver_carrier_lock     (resolver_carrier_lock),
    .framer_carrier_lock       (framer_regs_lock),
    .carrier_timing_error_valid(carrier_timing_error_valid),
    .carrier_timing_error_item (carrier_timing_error_item),
    .carrier_resolver_valid    (carrier_resolver_valid),
    .carrier_resolver_ready    (carrier_resolver_ready),
    .carrier_resolver_item     (carrier_resolver_item),
    .carrier_acq_request       (carrier_acq_request),
    .carrier_acq_request_parity(carrier_acq_request_parity),
    .carrier_acq_preloaded     (carrier_acq_preloaded),
    .carrier_timing_lock       (carrier_timing_lock),
    .carrier_regs_lock         (carrier_regs_lock),
    .carrier_regs_lock_lost    (carrier_regs_lock_lost),
    .carrier_regs_mer_error    (carrier_regs_mer_error),
    .carrier_regs_mer_signal   (carrier_regs_mer_signal),
    .carrier_regs_noise        (carrier_regs_noise),
    .carrier_timing_abandon    (carrier_timing_abandon),
    .carrier_regs_burst_abandoned(carrier_regs_burst_abandoned),
    .carrier_regs_burst_confirmed(carrier_regs_burst_confirmed),
    .carrier_regs_idle         (carrier_regs_idle)
  );

  // ==========================================================================
  // Ambiguity and node-sync resolver
  // ==========================================================================
  svk_resolver #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_resolver (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .regs_config             (regs_config),
    .regs_state              (regs_state),
    .regs_restart            (regs_restart),
    .carrier_resolver_valid  (carrier_resolver_valid),
    .carrier_resolver_ready  (carrier_resolver_ready),
    .carrier_resolver_item   (carrier_resolver_item),
    .framer_resolver_flip    (framer_resolver_flip),
    .resolver_viterbi_valid  (resolver_viterbi_valid),
    .resolver_viterbi_ready  (resolver_viterbi_ready),
    .resolver_viterbi_item   (resolver_viterbi_item),
    .resolver_acq_request    (resolver_acq_request),
    .resolver_acq_request_parity(resolver_acq_request_parity),
    .resolver_carrier_lock   (resolver_carrier_lock),
    .resolver_regs_lock      (resolver_regs_lock),
    .resolver_regs_hypothesis(resolver_regs_hypothesis),
    .resolver_regs_slip      (resolver_regs_slip),
    .resolver_regs_timeout   (resolver_regs_timeout),
    .resolver_regs_idle      (resolver_regs_idle)
  );

  // ==========================================================================
  // Viterbi decoder
  // ==========================================================================
  svk_viterbi #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_viterbi (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .regs_config           (regs_config),
    .regs_state            (regs_state),
    .regs_restart          (regs_restart),
    .resolver_viterbi_valid(resolver_viterbi_valid),
    .resolver_viterbi_ready(resolver_viterbi_ready),
    .resolver_viterbi_item (resolver_viterbi_item),
    .viterbi_framer_valid  (viterbi_framer_valid),
    .viterbi_framer_ready  (viterbi_framer_ready),
    .viterbi_framer_item   (viterbi_framer_item),
    .viterbi_regs_idle     (viterbi_regs_idle)
  );

  // ==========================================================================
  // Frame sync, descrambler and deinterleaver
  // ==========================================================================
  svk_framer #(
    .NUM_CARRIERS(NUM_CARRIERS)
  ) u_framer (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .regs_config              (regs_config),
    .regs_state               (regs_state),
    .regs_restart             (regs_restart),
    .viterbi_framer_valid     (viterbi_framer_valid),
    .viterbi_framer_ready     (viterbi_framer_ready),
    .viterbi_framer_item      (viterbi_framer_item),
    .framer_resolver_flip     (framer_resolver_flip),
    .framer_rs_valid          (framer_rs_valid),
    .framer_rs_ready          (framer_rs_ready),
    .framer_rs_item           (framer_rs_item),
    .framer_regs_lock         (framer_regs_lock),
    .framer_regs_sync_loss    (framer_regs_sync_loss),
    .framer_regs_polarity_slip(framer_regs_polarity_slip),
    .framer_regs_hunt_overflow(framer_regs_hunt_overflow),
    .framer_regs_sync_error   (framer_regs_sync_error),
    .framer_regs_idle         (framer_regs_idle)
  );

  // ==========================================================================
  // Reed-Solomon decoder
  // ==========================================================================
  svk_rs_decoder #(
    .NUM_CARRIERS(NUM_CARRIERS)
  ) u_rs_decoder (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .regs_config            (regs_config),
    .regs_state             (regs_state),
    .regs_restart           (regs_restart),
    .framer_rs_valid        (framer_rs_valid),
    .framer_rs_ready        (framer_rs_ready),
    .framer_rs_item         (framer_rs_item),
    .rs_output_valid        (rs_output_valid),
    .rs_output_item         (rs_output_item),
    .rs_regs_corrected_valid(rs_regs_corrected_valid),
    .rs_regs_corrected      (rs_regs_corrected),
    .rs_regs_uncorrectable  (rs_regs_uncorrectable),
    .rs_regs_idle           (rs_regs_idle)
  );

  // ==========================================================================
  // Output stage
  // ==========================================================================
  svk_output #(
    .NUM_CARRIERS(NUM_CARRIERS)
  ) u_output (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .regs_config          (regs_config),
    .regs_state           (regs_state),
    .regs_restart         (regs_restart),
    .rs_output_valid      (rs_output_valid),
    .rs_output_item       (rs_output_item),
    .axis_tvalid          (axis_tvalid),
    .axis_tready          (axis_tready),
    .axis_tdata           (axis_tdata),
    .axis_tlast           (axis_tlast),
    .axis_tid             (axis_tid),
    .axis_tuser           (axis_tuser),
    .axis_carrier_ready   (axis_carrier_ready),
    .output_regs_delivered(output_regs_delivered),
    .output_regs_dropped  (output_regs_dropped),
    .output_regs_idle     (output_regs_idle)
  );

endmodule
