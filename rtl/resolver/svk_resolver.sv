// ============================================================================
// svk_resolver.sv : ambiguity and node-sync resolver
// ============================================================================

module svk_resolver
  import svk_pkg::*;
  import svk_resolver_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 16,
    parameter int unsigned SOFT_WIDTH   = 4
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  svk_carrier_config_t [NUM_CARRIERS-1:0]      regs_config,
    input  svk_carrier_state_t  [NUM_CARRIERS-1:0]      regs_state,
    input  logic                [NUM_CARRIERS-1:0]      regs_restart,
    input  logic                                        carrier_resolver_valid,
    output logic                                        carrier_resolver_ready,
    input  svk_soft_item_t                              carrier_resolver_item,
    input  logic                [NUM_CARRIERS-1:0]      framer_resolver_flip,
    output logic                                        resolver_viterbi_valid,
    input  logic                                        resolver_viterbi_ready,
    output svk_code_bit_item_t                          resolver_viterbi_item,
    output logic                [NUM_CARRIERS-1:0]      resolver_acq_request,
    output logic                [NUM_CARRIERS-1:0]      resolver_acq_request_parity,
    output logic                [NUM_CARRIERS-1:0]      resolver_carrier_lock,
    output logic                [NUM_CARRIERS-1:0]      resolver_regs_lock,
    output logic                [NUM_CARRIERS-1:0][HYPOTHESIS_BITS-1:0] resolver_regs_hypothesis,
    output logic                [NUM_CARRIERS-1:0]      resolver_regs_slip,
    output logic                [NUM_CARRIERS-1:0]      resolver_regs_timeout,
    output logic                [NUM_CARRIERS-1:0]      resolver_regs_idle
);

  localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int unsigned COUNT_ADDRESS_BITS = $clog2(NUM_CARRIERS * PHASES);

  logic                                       pipeline_advance;
  logic                                       front_count_read;
  logic              [CARRIER_INDEX_BITS-1:0] front_count_carrier;
  logic              [        PHASE_BITS-1:0] front_count_phase;
  svk_resolver_bit_t                          front_select_bit_s1;
  logic              [   MAPS*COUNT_BITS-1:0] count_select_word;
  logic                                       select_count_write;
  logic              [CARRIER_INDEX_BITS-1:0] select_count_carrier;
  logic              [        PHASE_BITS-1:0] select_count_phase;
  logic              [   MAPS*COUNT_BITS-1:0] select_count_word;
  logic              [      NUM_CARRIERS-1:0] front_regs_idle;
  logic              [      NUM_CARRIERS-1:0] select_regs_idle;

  svk_resolver_front #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .SOFT_WIDTH  (SOFT_WIDTH)
  ) u_front (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_config           (regs_config),
      .regs_state            (regs_state),
      .regs_restart          (regs_restart),
      .carrier_resolver_valid(carrier_resolver_valid),
      .carrier_resolver_ready(carrier_resolver_ready),
      .carrier_resolver_item (carrier_resolver_item),
      .pipeline_advance      (pipeline_advance),
      .front_count_read      (front_count_read),
      .front_count_carrier   (front_count_carrier),
      .front_count_phase     (front_count_phase),
      .front_select_bit_s1   (front_select_bit_s1),
      .front_regs_idle       (front_regs_idle)
  );

  // Window counts, one word of four maps per carrier and phase
  svk_ram_1r1w #(
      .DEPTH (NUM_CARRIERS * PHASES),
      .WIDTH (MAPS * COUNT_BITS),
      .BYPASS(1'b0)
  ) u_counts (
      .clk          (clk),
      .write_enable (select_count_write),
      .write_address(COUNT_ADDRESS_BITS'({select_count_carrier, select_count_phase})),
      .write_data   (select_count_word),
      .read_enable  (front_count_read),
      .read_address (COUNT_ADDRESS_BITS'({front_count_carrier, front_count_phase})),
      .read_data    (count_select_word)
  );

  svk_resolver_select #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_select (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_config             (regs_config),
      .regs_state              (regs_state),
      .regs_restart            (regs_restart),
      .framer_resolver_flip    (framer_resolver_flip),
      .select_advance          (pipeline_advance),
      .front_select_bit_s1     (front_select_bit_s1),
      .count_select_word       (count_select_word),
      .select_count_write      (select_count_write),
      .select_count_carrier    (select_count_carrier),
      .select_count_phase      (select_count_phase),
      .select_count_word       (select_count_word),
      .resolver_viterbi_valid  (resolver_viterbi_valid),
      .resolver_viterbi_ready  (resolver_viterbi_ready),
      .resolver_viterbi_item   (resolver_viterbi_item),
      .resolver_acq_request    (resolver_acq_request),
      .resolver_acq_request_parity(resolver_acq_request_parity),
      .resolver_carrier_lock   (resolver_carrier_lock),
      .resolver_regs_lock      (resolver_regs_lock),
      .resolver_regs_hypothesis(resolver_regs_hypothesis),
      .resolver_regs_slip      (resolver_regs_slip),
      .resolver_regs_timeout   (resolver_regs_timeout),
      .select_regs_idle        (select_regs_idle)
  );

  // ==========================================================================
  // Idle per carrier
  // ==========================================================================
  logic [NUM_CARRIERS-1:0] idle_next;
  logic [NUM_CARRIERS-1:0] idle_q;

  // Idle leaves a clock late, so an item of an old run arriving at the input
  // is counted here before the front holds it
  always_comb begin
    idle_next = front_regs_idle & select_regs_idle;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      if (carrier_resolver_valid &&
          (carrier_resolver_item.tag.carrier == svk_carrier_t'(carrier)) &&
          (carrier_resolver_item.tag.epoch != regs_state[carrier].epoch)) begin
        idle_next[carrier] = 1'b0;
      end
    end
  end

  // Registered so that no path runs from a unit input to a unit output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '1;
    end else begin
      idle_q <= idle_next;
    end
  end

  assign resolver_regs_idle = idle_q;

endmodule
