// ============================================================================
// svk_regs_sequencer.sv : carrier restarts, start sequence and norm check
// ============================================================================

module svk_regs_sequencer
  import svk_pkg::*;
  import svk_regs_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         command_fire,
    input  logic                                         command_start,
    input  svk_carrier_t                                 command_carrier,
    input  svk_carrier_config_t [      NUM_CARRIERS-1:0] shadow,
    input  logic                [BURST_SYMBOLS_BITS-1:0] start_symbols,
    input  logic                [   BURST_FILL_BITS-1:0] start_fill,
    input  logic                [  BURST_RATE_WIDTH-1:0] start_rate,
    input  logic                                         engine_regs_norm_valid,
    input  svk_carrier_t                                 engine_regs_norm_carrier,
    input  logic                                         engine_regs_norm_error,
    input  logic                [      NUM_CARRIERS-1:0] units_regs_idle,
    output svk_carrier_config_t [      NUM_CARRIERS-1:0] active,
    output logic                [      NUM_CARRIERS-1:0] carrier_enable,
    output svk_epoch_t          [      NUM_CARRIERS-1:0] carrier_epoch,
    output logic                [      NUM_CARRIERS-1:0] carrier_starting,
    output logic                [      NUM_CARRIERS-1:0] carrier_busy,
    output logic                [      NUM_CARRIERS-1:0] norm_error,
    output logic                [      NUM_CARRIERS-1:0] norm_timeout,
    output logic                [      NUM_CARRIERS-1:0] norm_fail,
    output logic                                         norm_outstanding,
    output logic                [      NUM_CARRIERS-1:0] restart_fire,
    output logic                [      NUM_CARRIERS-1:0] regs_restart,
    output logic                [      NUM_CARRIERS-1:0] regs_acq_request,
    output logic                                         regs_engine_norm_valid,
    output svk_carrier_t                                 regs_engine_norm_carrier
);

  // ==========================================================================
  // Per-carrier state
  // ==========================================================================
  svk_carrier_config_t [NUM_CARRIERS-1:0]                     active_q;
  logic                [NUM_CARRIERS-1:0]                     enable_q;
  svk_epoch_t          [NUM_CARRIERS-1:0]                     epoch_q;
  logic                [NUM_CARRIERS-1:0]                     starting_q;
  logic                [NUM_CARRIERS-1:0]                     norm_pending_q;
  logic                [NUM_CARRIERS-1:0]                     norm_passed_q;
  logic                [NUM_CARRIERS-1:0]                     norm_error_q;
  logic                [NUM_CARRIERS-1:0]                     norm_timeout_q;
  logic                [NUM_CARRIERS-1:0]                     busy_q;
  logic                [NUM_CARRIERS-1:0][BUSY_HOLD_BITS-1:0] busy_hold_q;
  logic                [NUM_CARRIERS-1:0]                     restart_q;
  logic                [NUM_CARRIERS-1:0]                     enable_restart_q;
  logic                [NUM_CARRIERS-1:0]                     acq_request_q;

  logic                [NUM_CARRIERS-1:0]                     stop_restart;
  logic                [NUM_CARRIERS-1:0]                     start_restart;
  logic                [NUM_CARRIERS-1:0]                     enable_restart;
  logic                [NUM_CARRIERS-1:0]                     norm_pass;
  logic                [NUM_CARRIERS-1:0]                     norm_expired;

  // ==========================================================================
  // Restarts
  // ==========================================================================
  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      stop_restart[carrier]   = command_fire && (command_carrier == svk_carrier_t'(carrier));
      start_restart[carrier]  = stop_restart[carrier] && command_start;
      enable_restart[carrier] = norm_passed_q[carrier] && !busy_q[carrier];
      restart_fire[carrier]   = stop_restart[carrier] || enable_restart[carrier];
    end
  end

  // Burst length, fill and rate formed by the START check. The shadow holds
  // them at 0, which is what a STOP loads.
  svk_carrier_config_t [NUM_CARRIERS-1:0] load_set;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      load_set[carrier] = shadow[carrier];
      if (command_start) begin
        load_set[carrier].burst_symbols = start_symbols;
        load_set[carrier].burst_fill    = start_fill;
        load_set[carrier].burst_rate    = start_rate;
      end
    end
  end

  // Active set loads only on a command restart, the enabling restart keeps it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        active_q[carrier] <= ACTIVE_RESET;
      end
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (stop_restart[carrier]) begin
          active_q[carrier] <= load_set[carrier];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q         <= '0;
      epoch_q          <= '0;
      restart_q        <= '0;
      enable_restart_q <= '0;
      acq_request_q    <= '0;
      busy_q           <= '0;
      busy_hold_q      <= '0;
    end else begin
      restart_q        <= restart_fire;
      enable_restart_q <= enable_restart;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        // A burst carrier has no FFT acquisition
        acq_request_q[carrier] <= enable_restart_q[carrier] && !active_q[carrier].burst_mode;

        if (restart_fire[carrier]) begin
          enable_q[carrier] <= enable_restart[carrier];
          epoch_q[carrier]  <= epoch_q[carrier] + 1'b1;
        end

        // Idle reports are ignored for two clocks after a restart
        if (restart_fire[carrier]) begin
          busy_q[carrier]      <= 1'b1;
          busy_hold_q[carrier] <= BUSY_HOLD_CLOCKS;
        end else if (busy_hold_q[carrier] != '0) begin
          busy_hold_q[carrier] <= busy_hold_q[carrier] - 1'b1;
        end else if (units_regs_idle[carrier]) begin
          busy_q[carrier] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Coefficient norm check
  // ==========================================================================
  logic                               norm_outstanding_q;
  svk_carrier_t                       norm_carrier_q;
  logic                               norm_valid_q;
  logic         [NORM_TIMER_BITS-1:0] norm_timer_q;
  logic                               norm_answer;
  logic                               norm_expiry;
  logic                               norm_issue;
  svk_carrier_t                       norm_pick;

  assign norm_answer = norm_outstanding_q && engine_regs_norm_valid &&
                       (engine_regs_norm_carrier == norm_carrier_q);
  assign norm_expiry = norm_outstanding_q && !norm_answer && (norm_timer_q == '1);
  assign norm_issue = !norm_outstanding_q && (norm_pending_q != '0);

  // Lowest pending carrier first
  always_comb begin
    norm_pick = '0;
    for (int carrier = NUM_CARRIERS - 1; carrier >= 0; carrier--) begin
      if (norm_pending_q[carrier]) begin
        norm_pick = svk_carrier_t'(carrier);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_outstanding_q <= 1'b0;
      norm_carrier_q     <= '0;
      norm_valid_q       <= 1'b0;
      norm_timer_q       <= '0;
    end else begin
      norm_valid_q <= norm_issue;
      if (norm_issue) begin
        norm_outstanding_q <= 1'b1;
        norm_carrier_q     <= norm_pick;
        norm_timer_q       <= '0;
      end else if (norm_answer || norm_expiry) begin
        norm_outstanding_q <= 1'b0;
      end else if (norm_outstanding_q) begin
        norm_timer_q <= norm_timer_q + 1'b1;
      end
    end
  end

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      norm_pass[carrier]    = norm_answer && !engine_regs_norm_error &&
                              (norm_carrier_q == svk_carrier_t'(carrier));
      norm_expired[carrier] = norm_expiry && (norm_carrier_q == svk_carrier_t'(carrier));
      norm_fail[carrier]    = (norm_answer && engine_regs_norm_error &&
                               (norm_carrier_q == svk_carrier_t'(carrier))) ||
                              norm_expired[carrier];
    end
  end

  // ==========================================================================
  // Start sequence flags
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starting_q     <= '0;
      norm_pending_q <= '0;
      norm_passed_q  <= '0;
      norm_error_q   <= '0;
      norm_timeout_q <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (start_restart[carrier]) begin
          starting_q[carrier]     <= 1'b1;
          norm_pending_q[carrier] <= 1'b1;
          norm_error_q[carrier]   <= 1'b0;
          norm_timeout_q[carrier] <= 1'b0;
        end else begin
          if (norm_issue && (norm_pick == svk_carrier_t'(carrier))) begin
            norm_pending_q[carrier] <= 1'b0;
          end
          if (norm_pass[carrier]) begin
            norm_passed_q[carrier] <= 1'b1;
          end
          if (norm_fail[carrier]) begin
            starting_q[carrier]   <= 1'b0;
            norm_error_q[carrier] <= 1'b1;
          end
          if (norm_expired[carrier]) begin
            norm_timeout_q[carrier] <= 1'b1;
          end
          if (enable_restart[carrier]) begin
            starting_q[carrier]    <= 1'b0;
            norm_passed_q[carrier] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign active                   = active_q;
  assign carrier_enable           = enable_q;
  assign carrier_epoch            = epoch_q;
  assign carrier_starting         = starting_q;
  assign carrier_busy             = busy_q;
  assign norm_error               = norm_error_q;
  assign norm_timeout             = norm_timeout_q;
  assign norm_outstanding         = norm_outstanding_q;
  assign regs_restart             = restart_q;
  assign regs_acq_request         = acq_request_q;
  assign regs_engine_norm_valid   = norm_valid_q;
  assign regs_engine_norm_carrier = norm_carrier_q;

endmodule
