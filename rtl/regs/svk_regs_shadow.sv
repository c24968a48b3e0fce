// ============================================================================
// svk_regs_shadow.sv : shadow parameter sets and their register words
// ============================================================================

module svk_regs_shadow
  import svk_pkg::*;
  import svk_regs_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS = 16,
    localparam int unsigned SLOT_BITS    = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   write_enable,
    input  logic                [   SLOT_BITS-1:0] write_slot,
    input  logic                [ OFFSET_BITS-1:0] write_word,
    input  logic                [            31:0] write_data,
    input  logic                [   SLOT_BITS-1:0] read_slot,
    input  logic                [ OFFSET_BITS-1:0] read_word,
    output logic                [            31:0] read_data,
    output svk_carrier_config_t [NUM_CARRIERS-1:0] shadow
);

  svk_carrier_config_t [NUM_CARRIERS-1:0] shadow_q;
  // The fields formed at START have no register word
  /* verilator lint_off UNUSEDSIGNAL */
  svk_carrier_config_t                    read_set;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Write, one register word into the fields it holds
  // ==========================================================================
  // Each field takes the write data under its own enable, so no carrier's
  // set is read back through a slot multiplexer to be merged with the data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        shadow_q[carrier] <= CONFIG_RESET;
      end
    end else if (write_enable) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (write_slot == SLOT_BITS'(carrier)) begin
          unique case (write_word)
            WORD_NCO_WORD: begin
              shadow_q[carrier].nco_word <= write_data;
            end
            WORD_DECIMATION: begin
              shadow_q[carrier].cic_ratio      <= write_data[6:0];
              shadow_q[carrier].halfband_count <= write_data[9:8];
            end
            WORD_OUTPUT_GAIN: begin
              shadow_q[carrier].output_gain     <= write_data[17:0];
              shadow_q[carrier].output_exponent <= write_data[20:18];
            end
            WORD_TIMING_STEP: begin
              shadow_q[carrier].timing_step <= write_data[23:0];
            end
            WORD_TIMING_STEP_RECIP: begin
              shadow_q[carrier].timing_step_recip <= write_data[17:0];
            end
            WORD_TIMING_GAIN: begin
              shadow_q[carrier].timing_kp <= write_data[15:0];
              shadow_q[carrier].timing_ki <= write_data[31:16];
            end
            WORD_MODE: begin
              shadow_q[carrier].modulation         <= svk_modulation_e'(write_data[1:0]);
              shadow_q[carrier].code_rate          <= svk_code_rate_e'(write_data[6:4]);
              shadow_q[carrier].drop_uncorrectable <= write_data[8];
            end
            WORD_CARRIER_GAIN: begin
              shadow_q[carrier].carrier_kp <= write_data[15:0];
              shadow_q[carrier].carrier_ki <= write_data[31:16];
            end
            WORD_AGC: begin
              shadow_q[carrier].agc_reference <= write_data[15:0];
              shadow_q[carrier].agc_shift     <= write_data[20:16];
            end
            WORD_LOCK: begin
              shadow_q[carrier].lock_threshold   <= write_data[15:0];
              shadow_q[carrier].lock_window_log2 <= write_data[19:16];
              shadow_q[carrier].mer_window_log2  <= write_data[23:20];
            end
            WORD_ACQUISITION: begin
              shadow_q[carrier].acq_frames <= write_data[4:0];
              shadow_q[carrier].acq_settle <= write_data[31:16];
            end
            WORD_RESOLVER: begin
              shadow_q[carrier].resolver_window_log2 <= write_data[3:0];
              shadow_q[carrier].resolver_margin      <= write_data[15:8];
              shadow_q[carrier].resolver_threshold   <= write_data[23:16];
            end
            WORD_RESOLVER_TIMEOUT: begin
              shadow_q[carrier].resolver_timeout <= write_data[15:0];
            end
            WORD_FRAMER: begin
              shadow_q[carrier].framer_hits        <= write_data[3:0];
              shadow_q[carrier].framer_misses      <= write_data[7:4];
              shadow_q[carrier].framer_map_timeout <= write_data[31:16];
            end
            WORD_CARRIER_TIMEOUT: begin
              shadow_q[carrier].carrier_lock_timeout <= write_data[15:0];
            end
            WORD_BURST: begin
              shadow_q[carrier].burst_mode    <= write_data[0];
              shadow_q[carrier].burst_packets <= write_data[12:8];
              shadow_q[carrier].burst_confirm <= write_data[20:16];
            end
            WORD_BURST_DETECT: begin
              shadow_q[carrier].burst_threshold <= write_data[15:0];
            end
            WORD_BURST_GEAR: begin
              shadow_q[carrier].burst_gear <= write_data[15:0];
            end
            WORD_BURST_TIMING_GAIN: begin
              shadow_q[carrier].burst_timing_kp <= write_data[15:0];
              shadow_q[carrier].burst_timing_ki <= write_data[31:16];
            end
            WORD_BURST_CARRIER_GAIN: begin
              shadow_q[carrier].burst_carrier_kp <= write_data[15:0];
              shadow_q[carrier].burst_carrier_ki <= write_data[31:16];
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  assign shadow   = shadow_q;

  // ==========================================================================
  // Read, reserved bits are zero
  // ==========================================================================
  assign read_set = shadow_q[read_slot];

  always_comb begin
    read_data = '0;
    unique case (read_word)
      WORD_NCO_WORD: begin
        read_data = read_set.nco_word;
      end
      WORD_DECIMATION: begin
        read_data[6:0] = read_set.cic_ratio;
        read_data[9:8] = read_set.halfband_count;
      end
      WORD_OUTPUT_GAIN: begin
        read_data[17:0]  = read_set.output_gain;
        read_data[20:18] = read_set.output_exponent;
      end
      WORD_TIMING_STEP: begin
        read_data[23:0] = read_set.timing_step;
      end
      WORD_TIMING_STEP_RECIP: begin
        read_data[17:0] = read_set.timing_step_recip;
      end
      WORD_TIMING_GAIN: begin
        read_data = {read_set.timing_ki, read_set.timing_kp};
      end
      WORD_MODE: begin
        read_data[1:0] = read_set.modulation;
        read_data[6:4] = read_set.code_rate;
        read_data[8]   = read_set.drop_uncorrectable;
      end
      WORD_CARRIER_GAIN: begin
        read_data = {read_set.carrier_ki, read_set.carrier_kp};
      end
      WORD_AGC: begin
        read_data[15:0]  = read_set.agc_reference;
        read_data[20:16] = read_set.agc_shift;
      end
      WORD_LOCK: begin
        read_data[15:0]  = read_set.lock_threshold;
        read_data[19:16] = read_set.lock_window_log2;
        read_data[23:20] = read_set.mer_window_log2;
      end
      WORD_ACQUISITION: begin
        read_data[4:0]   = read_set.acq_frames;
        read_data[31:16] = read_set.acq_settle;
      end
      WORD_RESOLVER: begin
        read_data[3:0]   = read_set.resolver_window_log2;
        read_data[15:8]  = read_set.resolver_margin;
        read_data[23:16] = read_set.resolver_threshold;
      end
      WORD_RESOLVER_TIMEOUT: begin
        read_data[15:0] = read_set.resolver_timeout;
      end
      WORD_FRAMER: begin
        read_data[3:0]   = read_set.framer_hits;
        read_data[7:4]   = read_set.framer_misses;
        read_data[31:16] = read_set.framer_map_timeout;
      end
      WORD_CARRIER_TIMEOUT: begin
        read_data[15:0] = read_set.carrier_lock_timeout;
      end
      WORD_BURST: begin
        read_data[0]     = read_set.burst_mode;
        read_data[12:8]  = read_set.burst_packets;
        read_data[20:16] = read_set.burst_confirm;
      end
      WORD_BURST_DETECT: begin
        read_data[15:0] = read_set.burst_threshold;
      end
      WORD_BURST_GEAR: begin
        read_data[15:0] = read_set.burst_gear;
      end
      WORD_BURST_TIMING_GAIN: begin
        read_data = {read_set.burst_timing_ki, read_set.burst_timing_kp};
      end
      WORD_BURST_CARRIER_GAIN: begin
        read_data = {read_set.burst_carrier_ki, read_set.burst_carrier_kp};
      end
      default: begin
        read_data = '0;
      end
    endcase
  end

endmodule
