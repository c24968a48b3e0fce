// ============================================================================
// svk_formal_deinterleave.sv : deinterleaver ownership and branch delay proofs
// ============================================================================

module svk_formal_deinterleave
  import svk_pkg::*;
  import svk_framer_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input svk_carrier_state_t [NUM_CARRIERS-1:0] regs_state,
    input logic               [NUM_CARRIERS-1:0] regs_restart,
    input logic                                  queue_valid,
    input svk_framer_byte_t                      queue_item,
    input logic                                  output_room,
    input logic                                  pick
);

  localparam int unsigned MEMORY_DEPTH = NUM_CARRIERS * CARRIER_MEMORY;
  localparam int unsigned ADDRESS_BITS = $clog2(MEMORY_DEPTH);
  localparam branch_t LAST_BRANCH = branch_t'(BRANCHES - 1);

  typedef logic [CARRIER_INDEX_BITS-1:0] carrier_index_t;
  typedef logic [ADDRESS_BITS-1:0] address_t;

  function automatic address_t branch_start(input carrier_index_t carrier, input branch_t branch);
    return address_t'(int'(carrier) * CARRIER_MEMORY + branch_base(int'(branch)));
  endfunction

  function automatic pointer_t branch_cells(input branch_t branch);
    return pointer_t'(branch_length(int'(branch)));
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Registers without reset or update start at any value and keep it
  carrier_index_t watched;

  always @(posedge clk) begin
    watched <= watched;
  end

  logic                                              queue_ready;
  logic                                              output_valid;
  svk_byte_item_t                                    output_item;
  logic                                              holding;
  svk_tag_t                                          holding_tag;

  logic                                              first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (queue_item.tag.carrier < CARRIER_BITS'(NUM_CARRIERS));
    assume (int'(watched) < NUM_CARRIERS);
  end

  svk_framer_deinterleave #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_state               (regs_state),
      .regs_restart             (regs_restart),
      .queue_deinterleave_valid (queue_valid),
      .queue_deinterleave_ready (queue_ready),
      .queue_deinterleave_item  (queue_item),
      .deinterleave_output_valid(output_valid),
      .deinterleave_output_room (output_room),
      .deinterleave_output_item (output_item),
      .deinterleave_holding     (holding),
      .deinterleave_holding_tag (holding_tag)
  );

  // ==========================================================================
  // Branch of every byte, from the framing rule
  // ==========================================================================
  // The sync byte travels on branch 0 and every later byte on the next branch.
  // A burst has no interleaver, so its bytes take the bypass branch.
  logic           accept;
  carrier_index_t carrier;
  branch_t        branch;
  branch_t        [NUM_CARRIERS-1:0] next_branch;

  assign carrier = queue_item.tag.carrier[CARRIER_INDEX_BITS-1:0];
  assign accept  = queue_valid && queue_ready && regs_state[carrier].enable &&
                   regs_state[carrier].epoch == queue_item.tag.epoch && !regs_restart[carrier];
  assign branch  = queue_item.burst ? LAST_BRANCH :
                   (queue_item.sync || queue_item.start) ? '0 : next_branch[carrier];

  always @(posedge clk) begin
    if (!rst_n) begin
      next_branch <= '0;
    end else begin
      if (accept) begin
        next_branch[carrier] <= (branch == LAST_BRANCH) ? '0 : branch + 1'b1;
      end
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        if (regs_restart[lane]) begin
          next_branch[lane] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Context ownership
  // ==========================================================================
  logic                                              past_valid = 1'b0;
  logic                                              past_touched;
  logic [SCRAMBLER_BITS+BRANCH_BITS+PERIOD_BITS-1:0] past_lane;
  pointer_t           [           BRANCHES-2:0]      past_pointers;
  address_t                                          access_address;

  assign access_address = u_dut.address;

  always @(posedge clk) begin
    past_valid    <= rst_n;
    past_touched  <= (accept && carrier == watched) || regs_restart[watched];
    past_lane     <= u_dut.lanes[watched];
    past_pointers <= u_dut.pointers[watched];
  end

  always_comb begin
    if (rst_n) begin
      // Every access of carrier c on branch j stays inside that branch's cells
      if (accept && branch != LAST_BRANCH) begin
        assert (access_address >= branch_start(carrier, branch) &&
                access_address < branch_start(carrier, branch) + branch_cells(branch));
      end

      // A carrier's context changes only for its own bytes or its restart
      if (past_valid && !past_touched) begin
        assert (u_dut.lanes[watched] == past_lane && u_dut.pointers[watched] == past_pointers);
      end

      // Supporting invariants
      for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
        assert (next_branch[lane] <= LAST_BRANCH && u_dut.lanes[lane].branch == next_branch[lane]);
        for (int cell_branch = 0; cell_branch < BRANCHES - 1; cell_branch++) begin
          assert (u_dut.pointers[lane][cell_branch] < branch_cells(branch_t'(cell_branch)));
        end
      end
    end
  end

  // ==========================================================================
  // Branch delay of one tracked byte
  // ==========================================================================
  // A byte of the watched carrier taken on branch j must come back as the
  // output of exactly the 17 (11 - j)-th later byte on the same branch.
  logic     tracking = 1'b0;
  logic     written;
  branch_t  tracked_branch;
  pointer_t tracked_pointer;
  address_t tracked_address;
  logic [7:0] tracked_data;
  pointer_t visits;
  logic     check_now = 1'b0;
  logic     tracked_visit;
  logic [7:0] stored;
  logic [POINTER_BITS:0] pointer_sum;
  pointer_t expected_pointer;

  assign tracked_visit = accept && carrier == watched && branch == tracked_branch;
  assign stored        = u_dut.u_memory.g_flop.memory[tracked_address];
  assign pointer_sum   = (POINTER_BITS + 1)'(tracked_pointer) + (POINTER_BITS + 1)'(visits) + 1'b1;
  assign expected_pointer = (pointer_sum >= (POINTER_BITS + 1)'(branch_cells(tracked_branch))) ?
      pointer_t'(pointer_sum - (POINTER_BITS + 1)'(branch_cells(tracked_branch))) :
      pointer_t'(pointer_sum);

  always @(posedge clk) begin
    check_now <= 1'b0;
    if (!rst_n || (tracking && regs_restart[watched])) begin
      tracking <= 1'b0;
    end else if (!tracking) begin
      if (pick && accept && carrier == watched) begin
        tracked_branch  <= branch;
        tracked_pointer <= u_dut.pointer;
        tracked_address <= access_address;
        tracked_data    <= u_dut.plain;
        visits          <= '0;
        written         <= 1'b0;
        if (branch == LAST_BRANCH) begin
          check_now <= 1'b1;
        end else begin
          tracking <= 1'b1;
        end
      end
    end else begin
      written <= 1'b1;
      if (tracked_visit) begin
        if (visits == branch_cells(tracked_branch) - 1'b1) begin
          tracking  <= 1'b0;
          check_now <= 1'b1;
        end else begin
          visits <= visits + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (check_now) begin
        assert (holding && output_item.data == tracked_data &&
                output_item.tag.carrier == CARRIER_BITS'(watched));
      end

      // Supporting invariants
      if (tracking) begin
        assert (tracked_branch < LAST_BRANCH);
        assert (visits < branch_cells(tracked_branch) &&
                tracked_pointer < branch_cells(tracked_branch));
        assert (tracked_address == branch_start(watched, tracked_branch) +
                                   address_t'(tracked_pointer));
        assert (u_dut.pointers[watched][tracked_branch] == expected_pointer);
        if (written) begin
          assert (stored == tracked_data);
        end else begin
          assert (u_dut.write_phase && u_dut.address_d1 == tracked_address &&
                  u_dut.plain_d1 == tracked_data);
        end
      end
    end
  end

endmodule
