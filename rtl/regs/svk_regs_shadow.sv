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
  svk_carrier_config_t                    write_old;
  svk_carrier_config_t                    write_new;
  svk_carrier_config_t                    read_set;

  // ==========================================================================
  // Write, one register word into the fields it holds
  // ==========================================================================
  assign write_old = shadow_q[write_slot];

  always_comb begin
    write_new = write_old;
    unique case (write_word)
      WORD_NCO_WORD: begin
        write_new.nco_word = write_data;
      end
      WORD_DECIMATION: begin
        write_new.cic_ratio      = write_data[6:0];
        write_new.halfband_count = write_data[9:8];
      end
      WORD_OUTPUT_GAIN: begin
        write_new.output_gain     = write_data[17:0];
        write_new.output_exponent = write_data[20:18];
      end
      WORD_TIMING_STEP: begin
        write_new.timing_step = write_data[23:0];
      end
      WORD_TIMING_STEP_RECIP: begin
        write_new.timing_step_recip = write_data[17:0];
      end
      WORD_TIMING_GAIN: begin
        write_new.timing_kp = write_data[15:0];
        write_new.timing_ki = write_data[31:16];
      end
      WORD_MODE: begin
        write_new.modulation         = svk_modulation_e'(write_data[1:0]);
        write_new.code_rate          = svk_code_rate_e'(write_data[6:4]);
        write_new.drop_uncorrectable = write_data[8];
      end
      WORD_CARRIER_GAIN: begin
        write_new.carrier_kp = write_data[15:0];
        write_new.carrier_ki = write_data[31:16];
      end
      WORD_AGC: begin
        write_new.agc_reference = write_data[15:0];
        write_new.agc_shift     = write_data[20:16];
      end
      WORD_LOCK: begin
        write_new.lock_threshold   = write_data[15:0];
        write_new.lock_window_log2 = write_data[19:16];
        write_new.mer_window_log2  = write_data[23:20];
      end
      WORD_ACQUISITION: begin
        write_new.acq_frames = write_data[4:0];
        write_new.acq_settle = write_data[31:16];
      end
      WORD_RESOLVER: begin
        write_new.resolver_window_log2 = write_data[3:0];
        write_new.resolver_margin      = write_data[15:8];
        write_new.resolver_threshold   = write_data[23:16];
      end
      WORD_RESOLVER_TIMEOUT: begin
        write_new.resolver_timeout = write_data[15:0];
      end
      WORD_FRAMER: begin
        write_new.framer_hits        = write_data[3:0];
        write_new.framer_misses      = write_data[7:4];
        write_new.framer_map_timeout = write_data[31:16];
      end
      WORD_CARRIER_TIMEOUT: begin
        write_new.carrier_lock_timeout = write_data[15:0];
      end
      default: begin
        write_new = write_old;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        shadow_q[carrier] <= CONFIG_RESET;
      end
    end else if (write_enable) begin
      shadow_q[write_slot] <= write_new;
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
      default: begin
        read_data = '0;
      end
    endcase
  end

endmodule
