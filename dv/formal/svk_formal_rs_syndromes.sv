// ============================================================================
// svk_formal_rs_syndromes.sv : RS syndrome context of one carrier
// ============================================================================

module svk_formal_rs_syndromes
  import svk_pkg::*;
  import svk_rs_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 2,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input logic               [NUM_CARRIERS-1:0] regs_restart,
    input logic                                  framer_rs_valid,
    input svk_byte_item_t                        framer_rs_item
);

  localparam int unsigned SLOT_BITS = $clog2(HALVES * NUM_CARRIERS);
  localparam svk_rs_position_t LAST_INDEX = POSITION_BITS'(CODEWORD_BYTES - 1);

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;

  function automatic logic [SLOT_BITS-1:0] slot_of(input carrier_index_t carrier, input logic half);
    return SLOT_BITS'({carrier, half});
  endfunction

  // One Horner step of every syndrome, byte 0 the highest power
  function automatic svk_rs_syndromes_t horner(input svk_rs_syndromes_t syndromes,
                                               input logic [7:0] data);
    svk_rs_syndromes_t next;
    for (int unsigned root = 0; root < PARITY_BYTES; root++) begin
      next[root] = gf_multiply(syndromes[root], gf_alpha_power(root)) ^ data;
    end
    return next;
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Registers without reset or update start at any value and keep it
  carrier_index_t watched;

  always @(posedge clk) begin
    watched <= watched;
  end

  logic first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (int'(watched) < NUM_CARRIERS);
    assume (framer_rs_item.tag.carrier < CARRIER_BITS'(NUM_CARRIERS));
  end

  logic framer_rs_ready;

  svk_rs_decoder #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_config            ('0),
      .regs_state             (regs_state),
      .regs_restart           (regs_restart),
      .framer_rs_valid        (framer_rs_valid),
      .framer_rs_ready        (framer_rs_ready),
      .framer_rs_item         (framer_rs_item),
      .rs_output_valid        (),
      .rs_output_item         (),
      .rs_regs_corrected_valid(),
      .rs_regs_corrected      (),
      .rs_regs_uncorrectable  (),
      .rs_regs_idle           ()
  );

  // ==========================================================================
  // Shadow of the watched carrier, from its own bytes only
  // ==========================================================================
  logic                           take;
  logic                           shadow_active;
  svk_rs_position_t               shadow_index;
  svk_rs_position_t               take_index;
  logic                           shadow_half;
  svk_rs_syndromes_t              shadow_running;
  svk_rs_syndromes_t              shadow_previous;
  logic              [HALVES-1:0] final_valid = '0;
  svk_rs_syndromes_t [HALVES-1:0] final_syndromes;
  logic                           stage_watched;

  // Bytes are followed where they leave the input buffer
  logic                           offer_valid;
  svk_byte_item_t                 offer_item;

  assign offer_valid = u_dut.buffer_input_valid && u_dut.buffer_input_ready;
  assign offer_item = u_dut.buffer_input_item;

  assign take = offer_valid && offer_item.tag.carrier == CARRIER_BITS'(watched) &&
                regs_state[watched].enable && regs_state[watched].epoch == offer_item.tag.epoch &&
                !regs_restart[watched] && (offer_item.first || shadow_active);
  assign take_index = offer_item.first ? '0 : shadow_index + 1'b1;
  assign stage_watched = u_dut.valid_a && u_dut.carrier_a == watched;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_active <= 1'b0;
      final_valid   <= '0;
    end else begin
      if (take) begin
        shadow_active   <= take_index != LAST_INDEX;
        shadow_index    <= take_index;
        shadow_half     <= u_dut.input_half;
        shadow_previous <= shadow_running;
        shadow_running  <= horner(offer_item.first ? '0 : shadow_running, offer_item.data);
      end
      if (regs_restart[watched]) begin
        shadow_active <= 1'b0;
      end
      if (u_dut.last_a && stage_watched) begin
        final_valid[shadow_half]     <= 1'b1;
        final_syndromes[shadow_half] <= shadow_running;
      end
    end
  end

  // Final syndromes read for a job of the watched carrier
  logic              read_watched;
  logic              read_half;
  logic              read_expected_valid;
  svk_rs_syndromes_t read_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_watched <= 1'b0;
    end else begin
      read_watched <= u_dut.syndrome_read && u_dut.syndrome_read_address[SLOT_BITS-1:1] == watched;
    end
    read_half           <= u_dut.syndrome_read_address[0];
    read_expected_valid <= final_valid[u_dut.syndrome_read_address[0]];
    read_expected       <= final_syndromes[u_dut.syndrome_read_address[0]];
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // The decoder takes exactly the watched carrier's bytes that the shadow takes
      assert ((u_dut.input_take && u_dut.input_carrier == watched) == take);

      // Receive state of the watched carrier
      assert (u_dut.receive_active[watched] == shadow_active);
      if (shadow_active) begin
        assert (u_dut.receive_index[watched] == shadow_index &&
                u_dut.receive_half[watched] == shadow_half);
      end

      // Running syndromes read and written for the watched carrier
      if (stage_watched) begin
        assert (u_dut.index_a == shadow_index && u_dut.half_a == shadow_half);
        assert (u_dut.syndromes_next_a == shadow_running);
        if (!u_dut.first_a) begin
          assert (u_dut.syndromes_a == shadow_previous);
        end
      end

      // A read of a final word of the watched carrier returns its own syndromes
      if (read_watched && read_expected_valid) begin
        assert (u_dut.syndrome_read_data == read_expected);
      end

      // Supporting invariants
      for (int slot = 0; slot < 2; slot++) begin
        if (u_dut.buffer_slot_valid[slot]) begin
          assert (u_dut.buffer_slot_item[slot].tag.carrier < CARRIER_BITS'(NUM_CARRIERS));
        end
      end
      if (shadow_active && !stage_watched) begin
        assert (u_dut.u_running_syndromes.g_flop.memory[watched] == shadow_running);
      end
      if (stage_watched && !u_dut.first_a) begin
        assert (u_dut.u_running_syndromes.g_flop.memory[watched] == shadow_previous);
      end
      if (stage_watched) begin
        assert (u_dut.tag_a.carrier == CARRIER_BITS'(watched));
      end
    end

    // Reset leaves the final syndrome store alone
    for (int half = 0; half < HALVES; half++) begin
      if (final_valid[half]) begin
        assert (u_dut.u_syndrome_store.g_flop.memory[slot_of(watched, half[0])] ==
                final_syndromes[half]);
      end
    end
  end

endmodule
