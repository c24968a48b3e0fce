// ============================================================================
// svk_regs.sv : APB4 register file and carrier start control
// ============================================================================

module svk_regs
  import svk_pkg::*;
  import svk_regs_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned INPUT_WIDTH  = 14,
    parameter int unsigned SOFT_WIDTH   = 4
) (
    input logic clk,
    // The bound checker samples reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // The protection type is ignored by definition
    input logic [2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    output svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    output logic [NUM_CARRIERS-1:0] regs_restart,
    output logic [NUM_CARRIERS-1:0] regs_acq_request,
    output logic regs_engine_coef_valid,
    output svk_coef_address_t regs_engine_coef_address,
    output logic [COEF_WIDTH-1:0] regs_engine_coef_data,
    output logic regs_engine_norm_valid,
    output svk_carrier_t regs_engine_norm_carrier,
    input logic engine_regs_norm_valid,
    input svk_carrier_t engine_regs_norm_carrier,
    input logic engine_regs_norm_error,
    input logic [NUM_CARRIERS-1:0] engine_regs_overrun,
    input logic acq_regs_result_valid,
    input svk_acq_result_t acq_regs_result,
    input logic acq_regs_busy,
    input svk_carrier_t acq_regs_carrier,
    input logic [NUM_CARRIERS-1:0] carrier_regs_lock,
    input logic [NUM_CARRIERS-1:0] carrier_regs_lock_lost,
    input logic [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_error,
    input logic [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_signal,
    input logic [NUM_CARRIERS-1:0][15:0] carrier_regs_noise,
    input logic [NUM_CARRIERS-1:0] resolver_regs_lock,
    input logic [NUM_CARRIERS-1:0] resolver_regs_held,
    input logic [NUM_CARRIERS-1:0][HYPOTHESIS_BITS-1:0] resolver_regs_hypothesis,
    input logic [NUM_CARRIERS-1:0] resolver_regs_slip,
    input logic [NUM_CARRIERS-1:0] resolver_regs_timeout,
    input logic [NUM_CARRIERS-1:0] framer_regs_lock,
    input logic [NUM_CARRIERS-1:0] framer_regs_sync_loss,
    input logic [NUM_CARRIERS-1:0] framer_regs_polarity_slip,
    input logic [NUM_CARRIERS-1:0] framer_regs_hunt_overflow,
    input logic rs_regs_corrected_valid,
    input svk_count_event_t rs_regs_corrected,
    input logic [NUM_CARRIERS-1:0] rs_regs_uncorrectable,
    input logic [NUM_CARRIERS-1:0] output_regs_delivered,
    input logic [NUM_CARRIERS-1:0] output_regs_dropped,
    input logic [NUM_CARRIERS-1:0] engine_regs_idle,
    input logic [NUM_CARRIERS-1:0] timing_regs_idle,
    input logic [NUM_CARRIERS-1:0] acq_regs_idle,
    input logic [NUM_CARRIERS-1:0] carrier_regs_idle,
    input logic [NUM_CARRIERS-1:0] resolver_regs_idle,
    input logic [NUM_CARRIERS-1:0] viterbi_regs_idle,
    input logic [NUM_CARRIERS-1:0] framer_regs_idle,
    input logic [NUM_CARRIERS-1:0] rs_regs_idle,
    input logic [NUM_CARRIERS-1:0] output_regs_idle,
    input logic burst_regs_status_valid,
    input svk_burst_status_t burst_regs_status,
    input logic [NUM_CARRIERS-1:0] burst_regs_idle,
    input svk_burst_state_e [NUM_CARRIERS-1:0] timing_regs_burst_state,
    input logic [NUM_CARRIERS-1:0] carrier_regs_burst_abandoned,
    input logic [NUM_CARRIERS-1:0] carrier_regs_burst_confirmed,
    input logic [NUM_CARRIERS-1:0] framer_regs_sync_error,
    output logic irq
);

  localparam int unsigned SLOT_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  logic [NUM_CARRIERS-1:0] units_regs_idle;
  svk_carrier_config_t [NUM_CARRIERS-1:0] shadow;
  svk_carrier_config_t [NUM_CARRIERS-1:0] shadow_settled;
  svk_carrier_config_t [NUM_CARRIERS-1:0] active;
  logic [NUM_CARRIERS-1:0] carrier_enable;
  svk_epoch_t [NUM_CARRIERS-1:0] carrier_epoch;
  logic [NUM_CARRIERS-1:0] carrier_starting;
  logic [NUM_CARRIERS-1:0] carrier_busy;
  logic [NUM_CARRIERS-1:0] norm_error;
  logic [NUM_CARRIERS-1:0] norm_timeout;
  logic [NUM_CARRIERS-1:0] norm_fail;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic norm_outstanding;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CARRIERS-1:0] restart_fire;

  logic request_read;
  svk_regs_target_e request_target;
  svk_carrier_t request_carrier;
  logic [SLOT_BITS-1:0] request_slot;
  logic [OFFSET_BITS-1:0] request_word;
  logic [2:0] request_global;
  logic [31:0] request_read_data;
  logic [31:0] shadow_read_data;
  logic check_start;
  logic check_done;
  logic check_pass;
  logic mode_pass;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic length_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BURST_SYMBOLS_BITS-1:0] length_symbols;
  logic [BURST_FILL_BITS-1:0] length_fill;
  logic [BURST_RATE_WIDTH-1:0] own_rate;
  logic command_fire;
  logic command_start;
  svk_carrier_t command_carrier;
  logic register_write;
  logic [SLOT_BITS-1:0] register_slot;
  logic [OFFSET_BITS-1:0] register_word;
  logic [31:0] register_data;

  logic [NUM_CARRIERS-1:0][EVENT_COUNT-1:0] event_status;
  logic [NUM_CARRIERS-1:0][EVENT_COUNT-1:0] event_enable;
  logic [COUNTER_COUNT-1:0][NUM_CARRIERS-1:0][COUNTER_WIDTH-1:0] counter_value;
  logic [NUM_CARRIERS-1:0] carrier_interrupt;

  // ==========================================================================
  // APB access
  // ==========================================================================
  svk_regs_apb #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_apb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .carrier_enable          (carrier_enable),
      .carrier_starting        (carrier_starting),
      .carrier_busy            (carrier_busy),
      .shadow                  (shadow_settled),
      .request_read            (request_read),
      .request_target          (request_target),
      .request_carrier         (request_carrier),
      .request_slot            (request_slot),
      .request_word            (request_word),
      .request_global          (request_global),
      .request_read_data       (request_read_data),
      .check_start             (check_start),
      .check_done              (check_done),
      .check_pass              (check_pass),
      .command_fire            (command_fire),
      .command_start           (command_start),
      .command_carrier         (command_carrier),
      .register_write          (register_write),
      .register_slot           (register_slot),
      .register_word           (register_word),
      .register_data           (register_data),
      .regs_engine_coef_valid  (regs_engine_coef_valid),
      .regs_engine_coef_address(regs_engine_coef_address),
      .regs_engine_coef_data   (regs_engine_coef_data)
  );

  // ==========================================================================
  // Shadow parameter sets
  // ==========================================================================
  svk_regs_shadow #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(register_write),
      .write_slot  (register_slot),
      .write_word  (register_word),
      .write_data  (register_data),
      .read_slot   (request_slot),
      .read_word   (request_word),
      .read_data   (shadow_read_data),
      .shadow      (shadow)
  );

  // Checks and restarts see the rate's resolver settings, reads see the register
  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      shadow_settled[carrier] = apply_rate_resolver(shadow[carrier]);
    end
  end

  // ==========================================================================
  // Rate-rule check
  // ==========================================================================
  logic [NUM_CARRIERS-1:0]                        carrier_member;
  logic [NUM_CARRIERS-1:0][  CIC_RATIO_WIDTH-1:0] shadow_ratio;
  logic [NUM_CARRIERS-1:0][                  1:0] shadow_halfbands;
  logic [NUM_CARRIERS-1:0][TIMING_STEP_WIDTH-1:0] shadow_step;
  logic [NUM_CARRIERS-1:0][  CIC_RATIO_WIDTH-1:0] active_ratio;
  logic [NUM_CARRIERS-1:0][                  1:0] active_halfbands;
  logic [NUM_CARRIERS-1:0][TIMING_STEP_WIDTH-1:0] active_step;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      carrier_member[carrier]   = carrier_enable[carrier] || carrier_starting[carrier];
      shadow_ratio[carrier]     = shadow[carrier].cic_ratio;
      shadow_halfbands[carrier] = shadow[carrier].halfband_count;
      shadow_step[carrier]      = shadow[carrier].timing_step;
      active_ratio[carrier]     = active[carrier].cic_ratio;
      active_halfbands[carrier] = active[carrier].halfband_count;
      active_step[carrier]      = active[carrier].timing_step;
    end
  end

  svk_regs_rule_check #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_rule_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .check_start     (check_start),
      .check_carrier   (request_slot),
      .carrier_member  (carrier_member),
      .shadow_ratio    (shadow_ratio),
      .shadow_halfbands(shadow_halfbands),
      .shadow_step     (shadow_step),
      .active_ratio    (active_ratio),
      .active_halfbands(active_halfbands),
      .active_step     (active_step),
      .mode_pass       (mode_pass),
      .check_done      (check_done),
      .check_pass      (check_pass),
      .own_rate        (own_rate)
  );

  // ==========================================================================
  // Modulation and burst start checks
  // ==========================================================================
  svk_regs_mode_check u_mode_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .check_start(check_start),
      .check_set  (shadow_settled[request_slot]),
      .mode_pass  (mode_pass)
  );

  // ==========================================================================
  // Burst payload length
  // ==========================================================================
  svk_regs_burst_length u_burst_length (
      .clk           (clk),
      .rst_n         (rst_n),
      .check_start   (check_start),
      .check_set     (shadow_settled[request_slot]),
      .length_valid  (length_valid),
      .length_symbols(length_symbols),
      .length_fill   (length_fill)
  );

  // ==========================================================================
  // Restarts and start sequence
  // ==========================================================================
  // Idle of every unit
  assign units_regs_idle = engine_regs_idle & timing_regs_idle & acq_regs_idle &
                           carrier_regs_idle & resolver_regs_idle & viterbi_regs_idle &
                           framer_regs_idle & rs_regs_idle & output_regs_idle & burst_regs_idle;

  svk_regs_sequencer #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_sequencer (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .command_fire            (command_fire),
      .command_start           (command_start),
      .command_carrier         (command_carrier),
      .shadow                  (shadow_settled),
      .start_symbols           (length_symbols),
      .start_fill              (length_fill),
      .start_rate              (own_rate),
      .engine_regs_norm_valid  (engine_regs_norm_valid),
      .engine_regs_norm_carrier(engine_regs_norm_carrier),
      .engine_regs_norm_error  (engine_regs_norm_error),
      .units_regs_idle         (units_regs_idle),
      .active                  (active),
      .carrier_enable          (carrier_enable),
      .carrier_epoch           (carrier_epoch),
      .carrier_starting        (carrier_starting),
      .carrier_busy            (carrier_busy),
      .norm_error              (norm_error),
      .norm_timeout            (norm_timeout),
      .norm_fail               (norm_fail),
      .norm_outstanding        (norm_outstanding),
      .restart_fire            (restart_fire),
      .regs_restart            (regs_restart),
      .regs_acq_request        (regs_acq_request),
      .regs_engine_norm_valid  (regs_engine_norm_valid),
      .regs_engine_norm_carrier(regs_engine_norm_carrier)
  );

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      regs_config[carrier]       = active[carrier];
      regs_state[carrier].enable = carrier_enable[carrier];
      regs_state[carrier].epoch  = carrier_epoch[carrier];
    end
  end

  // ==========================================================================
  // Events, counters and interrupt
  // ==========================================================================
  svk_regs_events #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_events (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .engine_regs_overrun         (engine_regs_overrun),
      .carrier_regs_lock_lost      (carrier_regs_lock_lost),
      .resolver_regs_slip          (resolver_regs_slip),
      .resolver_regs_timeout       (resolver_regs_timeout),
      .framer_regs_sync_loss       (framer_regs_sync_loss),
      .framer_regs_polarity_slip   (framer_regs_polarity_slip),
      .framer_regs_hunt_overflow   (framer_regs_hunt_overflow),
      .rs_regs_corrected_valid     (rs_regs_corrected_valid),
      .rs_regs_corrected           (rs_regs_corrected),
      .rs_regs_uncorrectable       (rs_regs_uncorrectable),
      .output_regs_delivered       (output_regs_delivered),
      .output_regs_dropped         (output_regs_dropped),
      .acq_regs_result_valid       (acq_regs_result_valid),
      .acq_regs_result_carrier     (acq_regs_result.carrier),
      .norm_fail                   (norm_fail),
      .carrier_regs_burst_abandoned(carrier_regs_burst_abandoned),
      .carrier_regs_burst_confirmed(carrier_regs_burst_confirmed),
      .framer_regs_sync_error      (framer_regs_sync_error),
      .register_write              (register_write),
      .register_slot               (register_slot),
      .register_word               (register_word),
      .register_data               (register_data[EVENT_COUNT-1:0]),
      .event_status                (event_status),
      .event_enable                (event_enable),
      .counter_value               (counter_value),
      .carrier_interrupt           (carrier_interrupt),
      .irq                         (irq)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  svk_regs_status #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .INPUT_WIDTH (INPUT_WIDTH),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_status (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .request_read            (request_read),
      .request_target          (request_target),
      .request_carrier         (request_carrier),
      .request_slot            (request_slot),
      .request_word            (request_word),
      .request_global          (request_global),
      .request_read_data       (request_read_data),
      .shadow_read_data        (shadow_read_data),
      .carrier_enable          (carrier_enable),
      .carrier_epoch           (carrier_epoch),
      .carrier_starting        (carrier_starting),
      .carrier_busy            (carrier_busy),
      .norm_error              (norm_error),
      .norm_timeout            (norm_timeout),
      .restart_fire            (restart_fire),
      .event_status            (event_status),
      .event_enable            (event_enable),
      .counter_value           (counter_value),
      .carrier_interrupt       (carrier_interrupt),
      .acq_regs_result_valid   (acq_regs_result_valid),
      .acq_regs_result         (acq_regs_result),
      .acq_regs_busy           (acq_regs_busy),
      .acq_regs_carrier        (acq_regs_carrier),
      .carrier_regs_lock       (carrier_regs_lock),
      .carrier_regs_mer_error  (carrier_regs_mer_error),
      .carrier_regs_mer_signal (carrier_regs_mer_signal),
      .carrier_regs_noise      (carrier_regs_noise),
      .resolver_regs_lock      (resolver_regs_lock),
      .resolver_regs_held      (resolver_regs_held),
      .resolver_regs_hypothesis(resolver_regs_hypothesis),
      .framer_regs_lock        (framer_regs_lock),
      .burst_regs_status_valid (burst_regs_status_valid),
      .burst_regs_status       (burst_regs_status),
      .timing_regs_burst_state (timing_regs_burst_state)
  );

endmodule
