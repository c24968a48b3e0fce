// ============================================================================
// svk_resolver_emit.sv : mapped code bit and output register
// ============================================================================

module svk_resolver_emit
  import svk_pkg::*;
  import svk_resolver_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    // The mapping reads only some fields of the bit
    /* verilator lint_off UNUSEDSIGNAL */
    input svk_resolver_bit_t bit_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              send_s3,
    input svk_hypothesis_t   hypothesis_s3,
    input svk_code_rate_e    rate_s3,
    input logic              bpsk_s3,
    input logic              psk8_s3,
    input logic              resolution_change_s3,

    output logic               resolver_viterbi_valid,
    output svk_code_bit_item_t resolver_viterbi_item
);

  logic signed        [     MAX_SOFT_WIDTH-1:0] value_s3;
  logic                                         invert_s3;
  logic               [        LENGTH_BITS-1:0] position_sum;
  logic               [        LENGTH_BITS-1:0] length_s3;
  logic               [         PHASE_BITS-1:0] position_s3;
  svk_code_bit_item_t                           output_item;

  // 8PSK slot and inversion of the symmetry
  logic               [$clog2(SOFT_VALUES)-1:0] slot_8psk;
  logic               [   SLOTS_PER_TRIPLE-1:0] inversion_8psk;

  always_comb begin
    inversion_8psk = symmetry_inversion(hypothesis_s3.map[3], hypothesis_s3.map[2:1]);
    slot_8psk      = (bit_s3.slot == 2'd2) ? 3'd2 : 3'(bit_s3.slot ^ {1'b0, hypothesis_s3.map[1]});
    if (hypothesis_s3.map[0]) begin
      slot_8psk = slot_8psk + 3'(SOFT_SLOT_T45);
    end
  end

  always_comb begin
    logic take_q;
    take_q    = 1'b0;
    invert_s3 = 1'b0;
    if (bpsk_s3) begin
      take_q = 1'b0;
    end else if (!bit_s3.second) begin
      take_q = (hypothesis_s3.map == MAP_ROTATE) || (hypothesis_s3.map == MAP_SWAP);
    end else begin
      take_q    = (hypothesis_s3.map == MAP_IDENTITY) || (hypothesis_s3.map == MAP_SWAP_ROTATE);
      invert_s3 = (hypothesis_s3.map == MAP_ROTATE) || (hypothesis_s3.map == MAP_SWAP_ROTATE);
    end
    value_s3 = take_q ? bit_s3.soft_values[SOFT_SLOT_Q] : bit_s3.soft_values[SOFT_SLOT_I];
    if (psk8_s3) begin
      value_s3  = bit_s3.soft_values[slot_8psk];
      invert_s3 = inversion_8psk[bit_s3.slot];
    end
    if (invert_s3) begin
      value_s3 = ~value_s3;
    end
  end

  assign length_s3 = period_length(rate_s3);
  assign position_sum = LENGTH_BITS'(bit_s3.position_base) + LENGTH_BITS'(hypothesis_s3.phase);
  assign position_s3  = PHASE_BITS'((position_sum >= length_s3) ? position_sum - length_s3 : position_sum);

  always_comb begin
    output_item                   = '0;
    output_item.tag.carrier       = bit_s3.carrier;
    output_item.tag.epoch         = bit_s3.epoch;
    output_item.value             = value_s3;
    output_item.position          = position_s3;
    output_item.resolution_change = resolution_change_s3;
    output_item.burst_start       = bit_s3.burst_first;
    output_item.burst_last        = bit_s3.burst_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolver_viterbi_valid <= 1'b0;
    end else if (advance) begin
      resolver_viterbi_valid <= send_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      resolver_viterbi_item <= output_item;
    end
  end

endmodule
