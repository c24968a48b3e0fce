// ============================================================================
// svk_rs_syndrome_checker.sv : per-carrier syndrome context assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_rs_syndrome_checker
  import svk_pkg::*;
  import svk_rs_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
    localparam int unsigned SLOT_BITS          = $clog2(HALVES * NUM_CARRIERS)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       input_take,
    input logic              [CARRIER_INDEX_BITS-1:0] input_carrier,
    input logic                                       input_first,
    input logic              [                   7:0] input_data,
    input logic                                       stage_valid,
    input logic              [CARRIER_INDEX_BITS-1:0] stage_carrier,
    input logic                                       stage_first,
    input svk_rs_syndromes_t                          stage_running,
    input svk_rs_syndromes_t                          stage_next,
    input logic                                       final_write,
    input logic              [         SLOT_BITS-1:0] final_address,
    input logic                                       final_read,
    input logic              [         SLOT_BITS-1:0] final_read_address,
    input svk_rs_syndromes_t                          final_read_data
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic svk_rs_syndromes_t horner(input svk_rs_syndromes_t syndromes,
                                               input logic [7:0] data);
    svk_rs_syndromes_t next;
    for (int unsigned root = 0; root < PARITY_BYTES; root++) begin
      next[root] = gf_multiply(syndromes[root], gf_alpha_power(root)) ^ data;
    end
    return next;
  endfunction

  // ==========================================================================
  // Shadow syndromes from each carrier's own bytes
  // ==========================================================================
  svk_rs_syndromes_t shadow_running [NUM_CARRIERS];
  svk_rs_syndromes_t shadow_previous[NUM_CARRIERS];
  svk_rs_syndromes_t shadow_final   [HALVES * NUM_CARRIERS];

  always_ff @(posedge clk) begin
    if (input_take) begin
      shadow_previous[input_carrier] <= shadow_running[input_carrier];
      shadow_running[input_carrier] <= horner(
          input_first ? '0 : shadow_running[input_carrier], input_data
      );
    end
    if (final_write) begin
      shadow_final[final_address] <= stage_next;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The running syndromes read and written for a byte are those of its own
  // carrier's earlier bytes, whatever other carriers sent in between
  a_running_own :
  assert property (stage_valid && !stage_first |-> stage_running == shadow_previous[stage_carrier]);
  a_running_next :
  assert property (stage_valid |-> stage_next == shadow_running[stage_carrier]);

  // A final word is read back as its own slot last received it
  a_final_own :
  assert property (final_read |=> final_read_data == shadow_final[$past(final_read_address)]);

endmodule

bind svk_rs_decoder svk_rs_syndrome_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_syndrome_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .input_take        (input_take),
    .input_carrier     (input_carrier),
    .input_first       (buffer_input_item.first),
    .input_data        (buffer_input_item.data),
    .stage_valid       (valid_a),
    .stage_carrier     (carrier_a),
    .stage_first       (first_a),
    .stage_running     (syndromes_a),
    .stage_next        (syndromes_next_a),
    .final_write       (u_syndrome_store.write_enable),
    .final_address     (u_syndrome_store.write_address),
    .final_read        (syndrome_read),
    .final_read_address(syndrome_read_address),
    .final_read_data   (syndrome_read_data)
);
