// ============================================================================
// svk_regs_apb.sv : APB4 decode, refusal and transfer control
// ============================================================================

module svk_regs_apb
  import svk_pkg::*;
  import svk_regs_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    localparam int unsigned SLOT_BITS    = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   apb_psel,
    input  logic                                   apb_penable,
    input  logic                                   apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits 1:0 are ignored by definition
    input  logic                [            15:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [            31:0] apb_pwdata,
    input  logic                [             3:0] apb_pstrb,
    output logic                [            31:0] apb_prdata,
    output logic                                   apb_pready,
    output logic                                   apb_pslverr,
    input  logic                [NUM_CARRIERS-1:0] carrier_enable,
    input  logic                [NUM_CARRIERS-1:0] carrier_starting,
    input  logic                [NUM_CARRIERS-1:0] carrier_busy,
    input  svk_carrier_config_t [NUM_CARRIERS-1:0] shadow,
    output logic                                   request_read,
    output svk_regs_target_e                       request_target,
    output svk_carrier_t                           request_carrier,
    output logic                [   SLOT_BITS-1:0] request_slot,
    output logic                [ OFFSET_BITS-1:0] request_word,
    output logic                [             2:0] request_global,
    input  logic                [            31:0] request_read_data,
    output logic                                   check_start,
    input  logic                                   check_done,
    input  logic                                   check_pass,
    output logic                                   command_fire,
    output logic                                   command_start,
    output svk_carrier_t                           command_carrier,
    output logic                                   register_write,
    output logic                [   SLOT_BITS-1:0] register_slot,
    output logic                [ OFFSET_BITS-1:0] register_word,
    output logic                [            31:0] register_data,
    output logic                                   regs_engine_coef_valid,
    output svk_coef_address_t                      regs_engine_coef_address,
    output logic                [  COEF_WIDTH-1:0] regs_engine_coef_data
);

  typedef enum logic [1:0] {
    APB_IDLE    = 2'd0,
    APB_CHECK   = 2'd1,
    APB_RESPOND = 2'd2
  } svk_regs_apb_state_e;

  // ==========================================================================
  // Request fields, first clock of the access phase
  // ==========================================================================
  svk_regs_apb_state_e                       apb_state_q;
  logic                                      access_phase;
  logic                                      access_first;
  svk_coef_bank_e                            request_bank;
  logic                [COEF_INDEX_BITS-1:0] request_index;
  logic                                      request_mapped;
  logic                                      request_read_only;
  logic                                      request_strobe_full;
  logic                                      request_value_legal;
  logic                                      request_coef_locked;
  logic                                      request_long;
  logic                                      request_start_allowed;
  logic                                      request_resolver_paired;
  logic                                      request_stop_refused;
  logic                                      request_stop_effective;
  logic                                      request_error;
  svk_regs_command_e                         request_command;

  assign access_phase        = apb_psel && apb_penable;
  assign access_first        = access_phase && (apb_state_q == APB_IDLE);
  assign request_read        = access_first && !apb_pwrite;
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
          WORD_NOISE, WORD_BURST_METRIC, WORD_BURST_FREQUENCY, WORD_BURST_TIMING,
          WORD_BURST_STATE: begin
            request_mapped    = 1'b1;
            request_read_only = 1'b1;
          end
          default: begin
            if ((request_word >= WORD_COUNTER_FIRST) &&
                (request_word < WORD_COUNTER_FIRST + OFFSET_BITS'(COUNTER_COUNT))) begin
              request_mapped    = 1'b1;
              request_read_only = 1'b1;
            end else if ((request_word >= WORD_NCO_WORD) &&
                         (request_word <= WORD_BURST_CARRIER_GAIN)) begin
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
          request_value_legal = (apb_pwdata[6:4] <= RATE_7_8);
        end
        WORD_AGC: begin
          request_value_legal = (apb_pwdata[15:0] >= AGC_REFERENCE_MIN) &&
                                (apb_pwdata[15:0] <= AGC_REFERENCE_MAX);
        end
        WORD_ACQUISITION: begin
          request_value_legal = (apb_pwdata[4:0] >= 5'd1) &&
                                (apb_pwdata[4:0] <= 5'(MAX_ACQ_FRAMES));
        end
        WORD_BURST: begin
          request_value_legal = (apb_pwdata[12:8] >= BURST_PACKETS_MIN) &&
                                (apb_pwdata[12:8] <= BURST_PACKETS_MAX) &&
                                (apb_pwdata[20:16] <= BURST_CONFIRM_MAX);
        end
        default: begin
          request_value_legal = 1'b1;
        end
      endcase
    end
  end

  // Command preconditions
  assign request_coef_locked = carrier_enable[request_slot] || carrier_starting[request_slot];
  assign request_long           = apb_pwrite && (request_target == TARGET_CARRIER) &&
                                  (request_word == WORD_CONTROL) &&
                                  (request_command == COMMAND_START);
  assign request_start_allowed  = request_strobe_full && !carrier_starting[request_slot] &&
                                  !carrier_busy[request_slot] && request_resolver_paired &&
                                  !((shadow[request_slot].cic_ratio == 7'd2) &&
                                    (shadow[request_slot].halfband_count == 2'd0));

  // Resolver threshold times the puncturing period L must stay below 128, the
  // weight of a wrong hypothesis per 256 code bits times L
  always_comb begin
    logic [10:0] threshold;
    logic [10:0] threshold_load;
    threshold = 11'(shadow[request_slot].resolver_threshold);
    unique case (shadow[request_slot].code_rate)
      RATE_1_2: threshold_load = threshold << 1;
      RATE_2_3: threshold_load = (threshold << 1) + threshold;
      RATE_3_4: threshold_load = threshold << 2;
      RATE_5_6: threshold_load = (threshold << 2) + (threshold << 1);
      default:  threshold_load = threshold << 3;
    endcase
    request_resolver_paired = threshold_load < 11'd128;
  end
  assign request_stop_refused   = carrier_starting[request_slot] ||
                                  (carrier_enable[request_slot] && carrier_busy[request_slot]);
  assign request_stop_effective = carrier_enable[request_slot] && !carrier_busy[request_slot];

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

  assign check_start = access_first && request_long;

  // ==========================================================================
  // Transfer control
  // ==========================================================================
  logic                                   pready_q;
  logic                                   pslverr_q;
  logic             [               31:0] prdata_q;
  logic                                   commit_write_q;
  logic                                   commit_command_q;
  logic                                   start_allowed_q;
  svk_regs_target_e                       commit_target_q;
  svk_carrier_t                           commit_carrier_q;
  logic             [    OFFSET_BITS-1:0] commit_word_q;
  svk_coef_bank_e                         commit_bank_q;
  logic             [COEF_INDEX_BITS-1:0] commit_index_q;
  logic             [               31:0] commit_data_q;
  logic                                   commit_fire;
  logic                                   coef_write;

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

  assign commit_fire     = (apb_state_q == APB_RESPOND) && access_phase;

  assign command_fire    = commit_fire && commit_command_q;
  assign command_start   = (svk_regs_command_e'(commit_data_q[1:0]) == COMMAND_START);
  assign command_carrier = commit_carrier_q;

  assign register_write  = commit_fire && commit_write_q && (commit_target_q == TARGET_CARRIER);
  assign register_slot   = commit_carrier_q[SLOT_BITS-1:0];
  assign register_word   = commit_word_q;
  assign register_data   = commit_data_q;

  assign apb_pready      = pready_q;
  assign apb_pslverr     = pready_q && pslverr_q;
  assign apb_prdata      = pready_q ? prdata_q : '0;

  // ==========================================================================
  // Coefficient window
  // ==========================================================================
  logic                               coef_valid_q;
  svk_coef_address_t                  coef_address_q;
  logic              [COEF_WIDTH-1:0] coef_data_q;

  assign coef_write = commit_fire && commit_write_q && (commit_target_q == TARGET_COEF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_valid_q <= 1'b0;
    end else begin
      coef_valid_q <= coef_write;
    end
  end

  always_ff @(posedge clk) begin
    if (coef_write) begin
      coef_address_q <= '{carrier: commit_carrier_q, bank: commit_bank_q, index: commit_index_q};
      coef_data_q    <= commit_data_q[COEF_WIDTH-1:0];
    end
  end

  assign regs_engine_coef_valid   = coef_valid_q;
  assign regs_engine_coef_address = coef_address_q;
  assign regs_engine_coef_data    = coef_data_q;

endmodule
