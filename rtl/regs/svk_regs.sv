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
    input  logic                                         clk,
    // The bound checker samples reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                         apb_psel,
    input  logic                                         apb_penable,
    input  logic                                         apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits 1:0 and the protection type are ignored by definition
    input  logic                [            15:0]       apb_paddr,
    input  logic                [            31:0]       apb_pwdata,
    input  logic                [             3:0]       apb_pstrb,
    input  logic                [             2:0]       apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                [            31:0]       apb_prdata,
    output logic                                         apb_pready,
    output logic                                         apb_pslverr,
    output svk_carrier_config_t [NUM_CARRIERS-1:0]       regs_config,
    output svk_carrier_state_t  [NUM_CARRIERS-1:0]       regs_state,
    output logic                [NUM_CARRIERS-1:0]       regs_restart,
    output logic                [NUM_CARRIERS-1:0]       regs_acq_request,
    output logic                                         regs_engine_coef_valid,
    output svk_coef_address_t                            regs_engine_coef_address,
    output logic                [  COEF_WIDTH-1:0]       regs_engine_coef_data,
    output logic                                         regs_engine_norm_valid,
    output svk_carrier_t                                 regs_engine_norm_carrier,
    input  logic                                         engine_regs_norm_valid,
    input  svk_carrier_t                                 engine_regs_norm_carrier,
    input  logic                                         engine_regs_norm_error,
    input  logic                [NUM_CARRIERS-1:0]       engine_regs_overrun,
    input  logic                                         acq_regs_result_valid,
    input  svk_acq_result_t                              acq_regs_result,
    input  logic                                         acq_regs_busy,
    input  svk_carrier_t                                 acq_regs_carrier,
    input  logic                [NUM_CARRIERS-1:0]       carrier_regs_lock,
    input  logic                [NUM_CARRIERS-1:0]       carrier_regs_lock_lost,
    input  logic                [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_error,
    input  logic                [NUM_CARRIERS-1:0][31:0] carrier_regs_mer_signal,
    input  logic                [NUM_CARRIERS-1:0][15:0] carrier_regs_noise,
    input  logic                [NUM_CARRIERS-1:0]       resolver_regs_lock,
    input  logic                [NUM_CARRIERS-1:0][ 4:0] resolver_regs_hypothesis,
    input  logic                [NUM_CARRIERS-1:0]       resolver_regs_slip,
    input  logic                [NUM_CARRIERS-1:0]       resolver_regs_timeout,
    input  logic                [NUM_CARRIERS-1:0]       framer_regs_lock,
    input  logic                [NUM_CARRIERS-1:0]       framer_regs_sync_loss,
    input  logic                [NUM_CARRIERS-1:0]       framer_regs_polarity_slip,
    input  logic                                         rs_regs_corrected_valid,
    input  svk_count_event_t                             rs_regs_corrected,
    input  logic                [NUM_CARRIERS-1:0]       rs_regs_uncorrectable,
    input  logic                [NUM_CARRIERS-1:0]       output_regs_delivered,
    input  logic                [NUM_CARRIERS-1:0]       output_regs_dropped,
    input  logic                [NUM_CARRIERS-1:0]       units_regs_idle,
    output logic                                         irq
);

  localparam int unsigned SLOT_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;

  typedef enum logic [1:0] {
    APB_IDLE    = 2'd0,
    APB_CHECK   = 2'd1,
    APB_RESPOND = 2'd2
  } svk_regs_apb_state_e;

  typedef enum logic [1:0] {
    TARGET_GLOBAL  = 2'd0,
    TARGET_CARRIER = 2'd1,
    TARGET_COEF    = 2'd2,
    TARGET_NONE    = 2'd3
  } svk_regs_target_e;

  // ==========================================================================
  // Per-carrier state
  // ==========================================================================
  svk_carrier_config_t [   NUM_CARRIERS-1:0]                     shadow_q;
  svk_carrier_config_t [   NUM_CARRIERS-1:0]                     active_q;
  logic                [   NUM_CARRIERS-1:0]                     enable_q;
  svk_epoch_t          [   NUM_CARRIERS-1:0]                     epoch_q;
  logic                [   NUM_CARRIERS-1:0]                     starting_q;
  logic                [   NUM_CARRIERS-1:0]                     norm_pending_q;
  logic                [   NUM_CARRIERS-1:0]                     norm_passed_q;
  logic                [   NUM_CARRIERS-1:0]                     norm_error_q;
  logic                [   NUM_CARRIERS-1:0]                     norm_timeout_q;
  logic                [   NUM_CARRIERS-1:0]                     busy_q;
  logic                [   NUM_CARRIERS-1:0][BUSY_HOLD_BITS-1:0] busy_hold_q;
  logic                [   NUM_CARRIERS-1:0]                     restart_q;
  logic                [   NUM_CARRIERS-1:0]                     enable_restart_q;
  logic                [   NUM_CARRIERS-1:0]                     acq_request_q;
  logic                [   NUM_CARRIERS-1:0]                     acq_done_q;
  logic                [   NUM_CARRIERS-1:0][     BIN_WIDTH-1:0] acq_bin_q;
  logic                [   NUM_CARRIERS-1:0][   PHASE_WIDTH-1:0] acq_frequency_q;

  logic                [   NUM_CARRIERS-1:0]                     stop_restart;
  logic                [   NUM_CARRIERS-1:0]                     start_restart;
  logic                [   NUM_CARRIERS-1:0]                     enable_restart;
  logic                [   NUM_CARRIERS-1:0]                     restart_fire;
  logic                [   NUM_CARRIERS-1:0]                     norm_pass;
  logic                [   NUM_CARRIERS-1:0]                     norm_fail;
  logic                [   NUM_CARRIERS-1:0]                     norm_expired;
  logic                [   NUM_CARRIERS-1:0]                     acq_store;

  // ==========================================================================
  // APB request decode, first clock of the access phase
  // ==========================================================================
  svk_regs_apb_state_e                                           apb_state_q;
  logic                                                          access_phase;
  logic                                                          access_first;
  svk_regs_target_e                                              request_target;
  svk_carrier_t                                                  request_carrier;
  logic                [      SLOT_BITS-1:0]                     request_slot;
  logic                [    OFFSET_BITS-1:0]                     request_word;
  logic                [                2:0]                     request_global;
  svk_coef_bank_e                                                request_bank;
  logic                [COEF_INDEX_BITS-1:0]                     request_index;
  logic                                                          request_mapped;
  logic                                                          request_read_only;
  logic                                                          request_strobe_full;
  logic                                                          request_value_legal;
  logic                                                          request_coef_locked;
  logic                                                          request_long;
  logic                                                          request_start_allowed;
  logic                                                          request_stop_refused;
  logic                                                          request_stop_effective;
  logic                                                          request_error;
  logic                [               31:0]                     request_read_data;
  svk_regs_command_e                                             request_command;

  assign access_phase        = apb_psel && apb_penable;
  assign access_first        = access_phase && (apb_state_q == APB_IDLE);
  assign request_strobe_full = (apb_pstrb == 4'hF);
  assign request_command     = svk_regs_command_e'(apb_pwdata[1:0]);
  assign request_global      = apb_paddr[4:2];
  assign request_word        = apb_paddr[7:2];
  assign request_bank        = svk_coef_bank_e'(apb_paddr[10:8]);
  assign request_index       = apb_paddr[7:2];

  // Block select
  always_comb begin
    request_target  = TARGET_NONE;
    request_carrier = '0;
    if (apb_paddr[15]) begin
      request_carrier = apb_paddr[14:11];
      if (32'(request_carrier) < NUM_CARRIERS) begin
        request_target = TARGET_COEF;
      end
    end else if (apb_paddr[15:12] == 4'h1) begin
      request_carrier = apb_paddr[11:8];
      if (32'(request_carrier) < NUM_CARRIERS) begin
        request_target = TARGET_CARRIER;
      end
    end else if (apb_paddr[15:5] == '0) begin
      request_target = TARGET_GLOBAL;
    end
  end

  assign request_slot = request_carrier[SLOT_BITS-1:0];

  // Word map and access type
  always_comb begin
    request_mapped    = 1'b0;
    request_read_only = 1'b0;
    unique case (request_target)
      TARGET_GLOBAL: begin
        request_mapped    = (request_global <= GLOBAL_BUSY_STATUS);
        request_read_only = 1'b1;
      end
      TARGET_CARRIER: begin
        unique case (request_word)
          WORD_CONTROL, WORD_EVENT_STATUS, WORD_EVENT_ENABLE, WORD_COUNTER_CLEAR: begin
            request_mapped = 1'b1;
          end
          WORD_STATUS, WORD_ACQ_BIN, WORD_ACQ_FREQUENCY, WORD_MER_ERROR, WORD_MER_SIGNAL,
          WORD_NOISE: begin
            request_mapped    = 1'b1;
            request_read_only = 1'b1;
          end
          default: begin
            if ((request_word >= WORD_COUNTER_FIRST) &&
                (request_word < WORD_COUNTER_FIRST + OFFSET_BITS'(COUNTER_COUNT))) begin
              request_mapped    = 1'b1;
              request_read_only = 1'b1;
            end else if ((request_word >= WORD_NCO_WORD) && (request_word <= WORD_CARRIER_TIMEOUT)) begin
              request_mapped = 1'b1;
            end
          end
        endcase
      end
      TARGET_COEF: begin
        if (request_bank == BANK_MATCHED) begin
          request_mapped = (request_index < COEF_INDEX_BITS'(MATCHED_SLOTS));
        end else if (request_bank <= BANK_COMPENSATOR) begin
          request_mapped = (request_index < COEF_INDEX_BITS'(PREFILTER_SLOTS));
        end
      end
      default: begin
        request_mapped = 1'b0;
      end
    endcase
  end

  // Field ranges enforced on write
  always_comb begin
    request_value_legal = 1'b1;
    if (request_target == TARGET_CARRIER) begin
      unique case (request_word)
        WORD_CONTROL: begin
          request_value_legal = (request_command != COMMAND_ILLEGAL);
        end
        WORD_DECIMATION: begin
          request_value_legal = (apb_pwdata[6:0] >= 7'(MIN_CIC_RATIO)) &&
                                (apb_pwdata[6:0] <= 7'(MAX_CIC_RATIO));
        end
        WORD_TIMING_STEP: begin
          request_value_legal = (apb_pwdata[23:0] >= TIMING_STEP_MIN) &&
                                (apb_pwdata[23:0] <= TIMING_STEP_MAX);
        end
        WORD_TIMING_STEP_RECIP: begin
          request_value_legal = (apb_pwdata[17:0] >= TIMING_RECIP_MIN) &&
                                (apb_pwdata[17:0] <= TIMING_RECIP_MAX);
        end
        WORD_MODE: begin
          request_value_legal = (apb_pwdata[1:0] <= MOD_OQPSK) && (apb_pwdata[6:4] <= RATE_7_8);
        end
        WORD_AGC: begin
          request_value_legal = (apb_pwdata[15:0] >= AGC_REFERENCE_MIN) &&
                                (apb_pwdata[15:0] <= AGC_REFERENCE_MAX);
        end
        WORD_ACQUISITION: begin
          request_value_legal = (apb_pwdata[4:0] >= 5'd1) &&
                                (apb_pwdata[4:0] <= 5'(MAX_ACQ_FRAMES));
        end
        default: begin
          request_value_legal = 1'b1;
        end
      endcase
    end
  end

  // Command preconditions
  assign request_coef_locked = enable_q[request_slot] || starting_q[request_slot];
  assign request_long           = apb_pwrite && (request_target == TARGET_CARRIER) &&
                                  (request_word == WORD_CONTROL) &&
                                  (request_command == COMMAND_START);
  assign request_start_allowed  = request_strobe_full && !starting_q[request_slot] &&
                                  !busy_q[request_slot] &&
                                  !((shadow_q[request_slot].cic_ratio == 7'd2) &&
                                    (shadow_q[request_slot].halfband_count == 2'd0));
  assign request_stop_refused   = starting_q[request_slot] ||
                                  (enable_q[request_slot] && busy_q[request_slot]);
  assign request_stop_effective = enable_q[request_slot] && !busy_q[request_slot];

  always_comb begin
    request_error = !request_mapped;
    if (apb_pwrite && request_mapped) begin
      request_error = request_read_only || !request_strobe_full || !request_value_legal;
      if ((request_target == TARGET_COEF) && request_coef_locked) begin
        request_error = 1'b1;
      end
      if ((request_target == TARGET_CARRIER) && (request_word == WORD_CONTROL) &&
          (request_command == COMMAND_STOP) && request_stop_refused) begin
        request_error = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [                     31:0]                                      shadow_read_data;
  logic [         NUM_CARRIERS-1:0][ EVENT_COUNT-1:0]                    event_status;
  logic [         NUM_CARRIERS-1:0][ EVENT_COUNT-1:0]                    event_enable;
  logic [        COUNTER_COUNT-1:0][NUM_CARRIERS-1:0][COUNTER_WIDTH-1:0] counter_value;
  logic [         NUM_CARRIERS-1:0]                                      carrier_interrupt;
  logic [         NUM_CARRIERS-1:0]                                      carrier_pending;
  logic [                     31:0]                                      status_word;
  logic [          OFFSET_BITS-1:0]                                      counter_word;
  logic [$clog2(COUNTER_COUNT)-1:0]                                      counter_select;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      carrier_pending[carrier] = |event_status[carrier];
    end
  end

  always_comb begin
    status_word        = '0;
    status_word[0]     = enable_q[request_slot];
    status_word[1]     = starting_q[request_slot];
    status_word[2]     = busy_q[request_slot];
    status_word[3]     = norm_error_q[request_slot];
    status_word[4]     = norm_timeout_q[request_slot];
    status_word[5]     = acq_done_q[request_slot];
    status_word[6]     = acq_regs_busy && (acq_regs_carrier == request_carrier);
    status_word[8]     = carrier_regs_lock[request_slot];
    status_word[9]     = resolver_regs_lock[request_slot];
    status_word[10]    = framer_regs_lock[request_slot];
    status_word[20:16] = resolver_regs_hypothesis[request_slot];
    status_word[25:24] = epoch_q[request_slot];
  end

  assign counter_word   = request_word - WORD_COUNTER_FIRST;
  assign counter_select = counter_word[$clog2(COUNTER_COUNT)-1:0];

  always_comb begin
    request_read_data = '0;
    unique case (request_target)
      TARGET_GLOBAL: begin
        unique case (request_global)
          GLOBAL_ID:            request_read_data = BLOCK_ID;
          GLOBAL_VERSION:       request_read_data = BLOCK_VERSION;
          GLOBAL_BUILD: begin
            request_read_data[4:0]   = 5'(NUM_CARRIERS);
            request_read_data[12:8]  = 5'(INPUT_WIDTH);
            request_read_data[19:16] = 4'(SOFT_WIDTH);
          end
          GLOBAL_IRQ_STATUS:    request_read_data[NUM_CARRIERS-1:0] = carrier_interrupt;
          GLOBAL_EVENT_PENDING: request_read_data[NUM_CARRIERS-1:0] = carrier_pending;
          GLOBAL_ENABLE_STATUS: request_read_data[NUM_CARRIERS-1:0] = enable_q;
          GLOBAL_BUSY_STATUS:   request_read_data[NUM_CARRIERS-1:0] = busy_q;
          default:              request_read_data = '0;
        endcase
      end
      TARGET_CARRIER: begin
        unique case (request_word)
          WORD_STATUS:        request_read_data = status_word;
          WORD_ACQ_BIN:       request_read_data = 32'(signed'(acq_bin_q[request_slot]));
          WORD_ACQ_FREQUENCY: request_read_data = acq_frequency_q[request_slot];
          WORD_MER_ERROR:     request_read_data = carrier_regs_mer_error[request_slot];
          WORD_MER_SIGNAL:    request_read_data = carrier_regs_mer_signal[request_slot];
          WORD_NOISE:         request_read_data[15:0] = carrier_regs_noise[request_slot];
          WORD_EVENT_STATUS:  request_read_data[EVENT_COUNT-1:0] = event_status[request_slot];
          WORD_EVENT_ENABLE:  request_read_data[EVENT_COUNT-1:0] = event_enable[request_slot];
          default: begin
            if (32'(counter_word) < COUNTER_COUNT) begin
              request_read_data = counter_value[counter_select][request_slot];
            end else begin
              request_read_data = shadow_read_data;
            end
          end
        endcase
      end
      default: begin
        request_read_data = '0;
      end
    endcase
  end

  // ==========================================================================
  // APB transfer control
  // ==========================================================================
  logic                                   check_done;
  logic                                   check_pass;
  logic                                   pready_q;
  logic                                   pslverr_q;
  logic             [               31:0] prdata_q;
  logic                                   commit_write_q;
  logic                                   commit_command_q;
  logic                                   start_allowed_q;
  svk_regs_target_e                       commit_target_q;
  svk_carrier_t                           commit_carrier_q;
  logic             [      SLOT_BITS-1:0] commit_slot;
  logic             [    OFFSET_BITS-1:0] commit_word_q;
  svk_coef_bank_e                         commit_bank_q;
  logic             [COEF_INDEX_BITS-1:0] commit_index_q;
  logic             [               31:0] commit_data_q;
  logic                                   commit_fire;
  logic                                   commit_register;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q      <= APB_IDLE;
      pready_q         <= 1'b0;
      pslverr_q        <= 1'b0;
      commit_write_q   <= 1'b0;
      commit_command_q <= 1'b0;
      start_allowed_q  <= 1'b0;
    end else begin
      unique case (apb_state_q)
        APB_IDLE: begin
          if (access_first) begin
            start_allowed_q <= request_start_allowed;
            if (request_long) begin
              apb_state_q <= APB_CHECK;
            end else begin
              apb_state_q <= APB_RESPOND;
              pready_q <= 1'b1;
              pslverr_q <= request_error;
              commit_write_q <= apb_pwrite && !request_error;
              commit_command_q <= apb_pwrite && !request_error &&
                                  (request_target == TARGET_CARRIER) &&
                                  (request_word == WORD_CONTROL) &&
                                  (request_command == COMMAND_STOP) && request_stop_effective;
            end
          end
        end
        APB_CHECK: begin
          if (check_done) begin
            apb_state_q      <= APB_RESPOND;
            pready_q         <= 1'b1;
            pslverr_q        <= !(start_allowed_q && check_pass);
            commit_write_q   <= 1'b0;
            commit_command_q <= start_allowed_q && check_pass;
          end
        end
        default: begin
          apb_state_q      <= APB_IDLE;
          pready_q         <= 1'b0;
          pslverr_q        <= 1'b0;
          commit_write_q   <= 1'b0;
          commit_command_q <= 1'b0;
        end
      endcase
    end
  end

  // Request fields held for the completing edge
  always_ff @(posedge clk) begin
    if (access_first) begin
      commit_target_q  <= request_target;
      commit_carrier_q <= request_carrier;
      commit_word_q    <= request_word;
      commit_bank_q    <= request_bank;
      commit_index_q   <= request_index;
      commit_data_q    <= apb_pwdata;
      prdata_q         <= apb_pwrite ? '0 : request_read_data;
    end
  end

  assign commit_slot     = commit_carrier_q[SLOT_BITS-1:0];
  assign commit_fire     = (apb_state_q == APB_RESPOND) && access_phase;
  assign commit_register = commit_fire && commit_write_q && (commit_target_q == TARGET_CARRIER);

  assign apb_pready      = pready_q;
  assign apb_pslverr     = pready_q && pslverr_q;
  assign apb_prdata      = pready_q ? prdata_q : '0;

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
      carrier_member[carrier]   = enable_q[carrier] || starting_q[carrier];
      shadow_ratio[carrier]     = shadow_q[carrier].cic_ratio;
      shadow_halfbands[carrier] = shadow_q[carrier].halfband_count;
      shadow_step[carrier]      = shadow_q[carrier].timing_step;
      active_ratio[carrier]     = active_q[carrier].cic_ratio;
      active_halfbands[carrier] = active_q[carrier].halfband_count;
      active_step[carrier]      = active_q[carrier].timing_step;
    end
  end

  svk_regs_rule_check #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_rule_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .check_start     (access_first && request_long),
      .check_carrier   (request_slot),
      .carrier_member  (carrier_member),
      .shadow_ratio    (shadow_ratio),
      .shadow_halfbands(shadow_halfbands),
      .shadow_step     (shadow_step),
      .active_ratio    (active_ratio),
      .active_halfbands(active_halfbands),
      .active_step     (active_step),
      .check_done      (check_done),
      .check_pass      (check_pass)
  );

  // ==========================================================================
  // Shadow parameter set
  // ==========================================================================

  svk_regs_shadow #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(commit_register),
      .write_slot  (commit_slot),
      .write_word  (commit_word_q),
      .write_data  (commit_data_q),
      .read_slot   (request_slot),
      .read_word   (request_word),
      .read_data   (shadow_read_data),
      .shadow      (shadow_q)
  );

  // ==========================================================================
  // Restarts
  // ==========================================================================
  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      stop_restart[carrier]  = 1'b0;
      start_restart[carrier] = 1'b0;
      if (commit_fire && commit_command_q && (commit_carrier_q == svk_carrier_t'(carrier))) begin
        stop_restart[carrier]  = 1'b1;
        start_restart[carrier] = (svk_regs_command_e'(commit_data_q[1:0]) == COMMAND_START);
      end
      enable_restart[carrier] = norm_passed_q[carrier] && !busy_q[carrier];
      restart_fire[carrier]   = stop_restart[carrier] || enable_restart[carrier];
    end
  end

  // Active set loads only on a command restart; the enabling restart keeps it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        active_q[carrier] <= CONFIG_RESET;
      end
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (stop_restart[carrier]) begin
          active_q[carrier] <= shadow_q[carrier];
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
      acq_request_q    <= enable_restart_q;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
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
  logic                               norm_timeout;
  logic                               norm_issue;
  svk_carrier_t                       norm_pick;

  assign norm_answer  = norm_outstanding_q && engine_regs_norm_valid &&
                        (engine_regs_norm_carrier == norm_carrier_q);
  assign norm_timeout = norm_outstanding_q && !norm_answer && (norm_timer_q == '1);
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
      end else if (norm_answer || norm_timeout) begin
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
      norm_expired[carrier] = norm_timeout && (norm_carrier_q == svk_carrier_t'(carrier));
      norm_fail[carrier]    = (norm_answer && engine_regs_norm_error &&
                               (norm_carrier_q == svk_carrier_t'(carrier))) ||
                              norm_expired[carrier];
    end
  end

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

  assign regs_engine_norm_valid   = norm_valid_q;
  assign regs_engine_norm_carrier = norm_carrier_q;

  // ==========================================================================
  // Coefficient window
  // ==========================================================================
  logic                               coef_valid_q;
  svk_coef_address_t                  coef_address_q;
  logic              [COEF_WIDTH-1:0] coef_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_valid_q <= 1'b0;
    end else begin
      coef_valid_q <= commit_fire && commit_write_q && (commit_target_q == TARGET_COEF);
    end
  end

  always_ff @(posedge clk) begin
    if (commit_fire && commit_write_q && (commit_target_q == TARGET_COEF)) begin
      coef_address_q <= '{
        carrier: commit_carrier_q,
        bank:    commit_bank_q,
        index:   commit_index_q
      };
      coef_data_q <= commit_data_q[COEF_WIDTH-1:0];
    end
  end

  assign regs_engine_coef_valid   = coef_valid_q;
  assign regs_engine_coef_address = coef_address_q;
  assign regs_engine_coef_data    = coef_data_q;

  // ==========================================================================
  // Acquisition result
  // ==========================================================================
  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      acq_store[carrier] = acq_regs_result_valid &&
                           (acq_regs_result.carrier == svk_carrier_t'(carrier));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_done_q      <= '0;
      acq_bin_q       <= '0;
      acq_frequency_q <= '0;
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (acq_store[carrier]) begin
          acq_bin_q[carrier]       <= acq_regs_result.bin;
          acq_frequency_q[carrier] <= acq_regs_result.frequency;
        end
        if (restart_fire[carrier]) begin
          acq_done_q[carrier] <= 1'b0;
        end else if (acq_store[carrier]) begin
          acq_done_q[carrier] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Events, counters and interrupt
  // ==========================================================================
  logic [NUM_CARRIERS-1:0][   EVENT_COUNT-1:0]                     event_set;
  logic [NUM_CARRIERS-1:0][ COUNTER_COUNT-1:0][INCREMENT_BITS-1:0] counter_increment;
  logic [NUM_CARRIERS-1:0][   EVENT_COUNT-1:0]                     status_clear;
  logic [NUM_CARRIERS-1:0][ COUNTER_COUNT-1:0]                     counter_clear;
  logic [NUM_CARRIERS-1:0]                                         enable_write;
  logic [NUM_CARRIERS-1:0][INCREMENT_BITS-1:0]                     corrected_count;

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      corrected_count[carrier] = (rs_regs_corrected_valid &&
                                  (rs_regs_corrected.carrier == svk_carrier_t'(carrier))) ?
                                 rs_regs_corrected.count : '0;

      counter_increment[carrier] = '0;
      counter_increment[carrier][EVENT_OVERRUN] = INCREMENT_BITS'(engine_regs_overrun[carrier]);
      counter_increment[carrier][EVENT_LOCK_LOSS]        = INCREMENT_BITS'(carrier_regs_lock_lost[carrier]);
      counter_increment[carrier][EVENT_CYCLE_SLIP] = INCREMENT_BITS'(resolver_regs_slip[carrier]);
      counter_increment[carrier][EVENT_RESOLVER_TIMEOUT] = INCREMENT_BITS'(resolver_regs_timeout[carrier]);
      counter_increment[carrier][EVENT_POLARITY_SLIP]    = INCREMENT_BITS'(framer_regs_polarity_slip[carrier]);
      counter_increment[carrier][EVENT_SYNC_LOSS] = INCREMENT_BITS'(framer_regs_sync_loss[carrier]);
      counter_increment[carrier][EVENT_CORRECTED] = corrected_count[carrier];
      counter_increment[carrier][EVENT_UNCORRECTABLE]    = INCREMENT_BITS'(rs_regs_uncorrectable[carrier]);
      counter_increment[carrier][EVENT_DELIVERED] = INCREMENT_BITS'(output_regs_delivered[carrier]);
      counter_increment[carrier][EVENT_DROPPED] = INCREMENT_BITS'(output_regs_dropped[carrier]);

      for (int event_bit = 0; event_bit < COUNTER_COUNT; event_bit++) begin
        event_set[carrier][event_bit] = (counter_increment[carrier][event_bit] != '0);
      end
      event_set[carrier][EVENT_NORM_ERROR] = norm_fail[carrier];
      event_set[carrier][EVENT_ACQ_DONE] = acq_store[carrier];

      status_clear[carrier] = '0;
      counter_clear[carrier] = '0;
      enable_write[carrier] = 1'b0;
      if (commit_register && (commit_carrier_q == svk_carrier_t'(carrier))) begin
        if (commit_word_q == WORD_EVENT_STATUS) begin
          status_clear[carrier] = commit_data_q[EVENT_COUNT-1:0];
        end
        if (commit_word_q == WORD_COUNTER_CLEAR) begin
          counter_clear[carrier] = commit_data_q[COUNTER_COUNT-1:0];
        end
        enable_write[carrier] = (commit_word_q == WORD_EVENT_ENABLE);
      end
    end
  end

  svk_regs_events #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .event_set        (event_set),
      .counter_increment(counter_increment),
      .status_clear     (status_clear),
      .counter_clear    (counter_clear),
      .enable_write     (enable_write),
      .enable_data      (commit_data_q[EVENT_COUNT-1:0]),
      .event_status     (event_status),
      .event_enable     (event_enable),
      .counter_value    (counter_value),
      .carrier_interrupt(carrier_interrupt),
      .irq              (irq)
  );

  // ==========================================================================
  // Outputs to the units
  // ==========================================================================
  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      regs_config[carrier]       = active_q[carrier];
      regs_state[carrier].enable = enable_q[carrier];
      regs_state[carrier].epoch  = epoch_q[carrier];
    end
  end

  assign regs_restart     = restart_q;
  assign regs_acq_request = acq_request_q;

endmodule
