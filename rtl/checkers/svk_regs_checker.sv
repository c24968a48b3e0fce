// ============================================================================
// svk_regs_checker.sv : APB4 protocol and restart invariants of svk_regs
// ============================================================================

module svk_regs_checker
  import svk_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   apb_psel,
    input logic                                   apb_penable,
    input logic                                   apb_pwrite,
    input logic                [            15:0] apb_paddr,
    input logic                [            31:0] apb_pwdata,
    input logic                [             3:0] apb_pstrb,
    input logic                [            31:0] apb_prdata,
    input logic                                   apb_pready,
    input logic                                   apb_pslverr,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] regs_config,
    input svk_carrier_state_t  [NUM_CARRIERS-1:0] regs_state,
    input logic                [NUM_CARRIERS-1:0] regs_restart,
    input logic                [NUM_CARRIERS-1:0] regs_acq_request,
    input logic                                   regs_engine_coef_valid,
    input svk_carrier_t                           regs_engine_coef_carrier,
    input logic                                   regs_engine_norm_valid,
    input svk_carrier_config_t [NUM_CARRIERS-1:0] shadow,
    input logic                [NUM_CARRIERS-1:0] carrier_busy,
    input logic                [NUM_CARRIERS-1:0] carrier_starting,
    input logic                [NUM_CARRIERS-1:0] restart_fire,
    input logic                                   norm_outstanding,
    input logic                                   command_fire,
    input logic                                   command_start,
    input logic                                   length_valid
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Sampled at the falling edge, because flops are only known once reset has acted
  always @(negedge clk) begin
    if (!rst_n) begin
      assert (!apb_pready && !apb_pslverr && (apb_prdata == '0))
      else $error("APB outputs active in reset");
    end
  end

  // ==========================================================================
  // APB4 master rules, checked on the requester
  // ==========================================================================
  apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_psel && !apb_penable) |=> (apb_psel && apb_penable));

  apb_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_psel && apb_penable && !apb_pready) |=>
      ($stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pstrb
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  ))));

  // ==========================================================================
  // APB4 completer rules
  // ==========================================================================
  apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> (apb_psel && apb_penable));

  apb_ready_single :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  apb_data_zero_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!apb_pready || apb_pwrite || apb_pslverr) |-> (apb_prdata == '0));

  // Long check bounded at NUM_CARRIERS + 6 wait states
  apb_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_psel && apb_penable && !apb_pready) |-> ##[1:NUM_CARRIERS+6] apb_pready);

  // ==========================================================================
  // Restart, epoch and start invariants per carrier
  // ==========================================================================
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    state_changes_on_restart :
    assert property (@(posedge clk) disable iff (!rst_n) ($changed(
        regs_state[carrier]
    ) || $changed(
        regs_config[carrier]
    )) |-> regs_restart[carrier]);

    epoch_steps_by_one :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_restart[carrier] |->
        (regs_state[carrier].epoch == $past(
        regs_state[carrier].epoch
    ) + 1'b1));

    restart_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_restart[carrier] |=> !regs_restart[carrier]);

    // The epoch can only move once the units have purged the previous one
    no_restart_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      restart_fire[carrier] |-> !carrier_busy[carrier]);

    acq_request_continuous :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_acq_request[carrier] |-> !regs_config[carrier].burst_mode);

    acq_request_after_enable :
    assert property (@(posedge clk) disable iff (!rst_n) regs_acq_request[carrier] |-> ($past(
        regs_restart[carrier]
    ) && regs_state[carrier].enable));

    enable_follows_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      (regs_restart[carrier] && regs_state[carrier].enable) |-> $past(
        carrier_starting[carrier]
    ));

    // A START is refused for 8PSK below four acquisition frames, except in burst mode
    enabled_8psk_frames :
    assert property (@(posedge clk) disable iff (!rst_n)
      (regs_state[carrier].enable && !regs_config[carrier].burst_mode &&
       (regs_config[carrier].modulation == MOD_8PSK)) |->
        (regs_config[carrier].acq_frames >= 5'd4));

    enabled_burst_modulation :
    assert property (@(posedge clk) disable iff (!rst_n)
      (regs_state[carrier].enable && regs_config[carrier].burst_mode) |->
        (regs_config[carrier].modulation != MOD_OQPSK));

    // Every enabled carrier carries the length formed at its START
    enabled_burst_length :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_state[carrier].enable |->
        ((regs_config[carrier].burst_symbols != '0) && (regs_config[carrier].burst_fill != 2'd3)));

    // Every tie rate needs a map timeout of at least three periods and at
    // least two hits
    enabled_tie_map_timeout :
    assert property (@(posedge clk) disable iff (!rst_n)
      (regs_state[carrier].enable &&
       (((regs_config[carrier].modulation == MOD_8PSK) &&
         ((regs_config[carrier].code_rate == RATE_2_3) ||
          (regs_config[carrier].code_rate == RATE_5_6) ||
          (regs_config[carrier].code_rate == RATE_7_8))) ||
        (((regs_config[carrier].modulation == MOD_QPSK) ||
          (regs_config[carrier].modulation == MOD_OQPSK)) &&
         (regs_config[carrier].code_rate == RATE_5_6)))) |->
        ((regs_config[carrier].framer_map_timeout >= 16'd3) &&
         (regs_config[carrier].framer_hits >= 4'd2)));

    // The reserved RESOLVER value 0 never reaches the units
    enabled_resolver_set :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_state[carrier].enable |->
        ({regs_config[carrier].resolver_window_log2, regs_config[carrier].resolver_margin,
          regs_config[carrier].resolver_threshold} != '0));

    shadow_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      (shadow[carrier].cic_ratio >= 7'(MIN_CIC_RATIO)) &&
      (shadow[carrier].cic_ratio <= 7'(MAX_CIC_RATIO)) &&
      (shadow[carrier].code_rate <= RATE_7_8) &&
      (shadow[carrier].acq_frames >= 5'd1) &&
      (shadow[carrier].acq_frames <= 5'(MAX_ACQ_FRAMES)) &&
      (shadow[carrier].timing_step >= 24'h40_0000) &&
      (shadow[carrier].timing_step <= 24'h80_0000) &&
        (shadow[carrier].timing_step_recip >= 18'h1_0000) &&
        (shadow[carrier].timing_step_recip <= 18'h2_0000) &&
        (shadow[carrier].agc_reference >= 16'h0001) &&
        (shadow[carrier].agc_reference <= 16'h7FFF) &&
        (shadow[carrier].burst_packets >= 5'd1) &&
        (shadow[carrier].burst_packets <= 5'd16) &&
        (shadow[carrier].burst_confirm <= 5'd16));
  end

  // ==========================================================================
  // Engine requests
  // ==========================================================================
  localparam int unsigned SLOT_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;

  logic [SLOT_BITS-1:0] coef_slot;

  assign coef_slot = regs_engine_coef_carrier[SLOT_BITS-1:0];

  coef_write_stopped_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_engine_coef_valid |->
      (32'(regs_engine_coef_carrier) < NUM_CARRIERS) && !regs_state[coef_slot].enable &&
      !carrier_starting[coef_slot]);

  start_length_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (command_fire && command_start) |-> length_valid);

  norm_request_single :
  assert property (@(posedge clk) disable iff (!rst_n) regs_engine_norm_valid |-> $past(
      !norm_outstanding
  ));

endmodule

bind svk_regs svk_regs_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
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
    .regs_config             (regs_config),
    .regs_state              (regs_state),
    .regs_restart            (regs_restart),
    .regs_acq_request        (regs_acq_request),
    .regs_engine_coef_valid  (regs_engine_coef_valid),
    .regs_engine_coef_carrier(regs_engine_coef_address.carrier),
    .regs_engine_norm_valid  (regs_engine_norm_valid),
    .shadow                  (shadow),
    .carrier_busy            (carrier_busy),
    .carrier_starting        (carrier_starting),
    .restart_fire            (restart_fire),
    .norm_outstanding        (norm_outstanding),
    .command_fire            (command_fire),
    .command_start           (command_start),
    .length_valid            (length_valid)
);
