// ============================================================================
// svk_resolver_checker_front.sv : symbol FIFO, register and idle assertions
// ============================================================================

// disable iff reads the asynchronous reset by design of SVA
/* verilator lint_off SYNCASYNCNET */
module svk_resolver_checker_front
  import svk_pkg::*;
  import svk_resolver_pkg::*;
#(
    parameter  int unsigned NUM_CARRIERS       = 16,
    localparam int unsigned CARRIER_INDEX_BITS = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input svk_carrier_state_t [     NUM_CARRIERS-1:0]                        regs_state,
    input logic               [     NUM_CARRIERS-1:0]                        regs_restart,
    input logic                                                              carrier_resolver_valid,
    input logic                                                              carrier_resolver_ready,
    input svk_soft_item_t                                                    carrier_resolver_item,
    input logic                                                              fifo_valid,
    input logic                                                              fifo_pop,
    input svk_soft_item_t                                                    fifo_item,
    input logic               [SYMBOL_LEVEL_BITS-1:0]                        fifo_level,
    input logic                                                              pop_stale,
    input logic               [     NUM_CARRIERS-1:0][SYMBOL_LEVEL_BITS-1:0] queued_count,
    input logic               [     NUM_CARRIERS-1:0][SYMBOL_LEVEL_BITS-1:0] stale_count,
    input logic                                                              item_valid,
    input logic                                                              item_leave,
    input svk_soft_item_t                                                    item,
    input logic                                                              item_live,
    input logic                                                              pipeline_advance,
    input logic                                                              bit_fire,
    input logic               [     NUM_CARRIERS-1:0]                        front_regs_idle
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef struct packed {
    svk_soft_item_t item;
    logic           old;
    int unsigned    restarts;
  } shadow_entry_t;

  // ==========================================================================
  // Shadow FIFO
  // ==========================================================================
  // An entry is old when it arrived with an earlier epoch or in the restart
  // clock of its carrier, or when its carrier has restarted since
  shadow_entry_t                           shadow          [           $];
  int unsigned                             restarts        [NUM_CARRIERS];
  logic                                    register_old;
  int unsigned                             shadow_queued   [NUM_CARRIERS];
  int unsigned                             shadow_old      [NUM_CARRIERS];
  logic           [      NUM_CARRIERS-1:0] shadow_idle;
  logic                                    shadow_head_old;
  svk_soft_item_t                          shadow_head;
  int unsigned                             shadow_level;
  logic                                    push_fire;
  logic           [CARRIER_INDEX_BITS-1:0] push_carrier;

  assign push_fire    = carrier_resolver_valid && carrier_resolver_ready;
  assign push_carrier = CARRIER_INDEX_BITS'(carrier_resolver_item.tag.carrier);

  function automatic logic entry_old(input shadow_entry_t entry);
    logic [CARRIER_INDEX_BITS-1:0] carrier;
    carrier = CARRIER_INDEX_BITS'(entry.item.tag.carrier);
    return entry.old || (entry.restarts != restarts[carrier]) || regs_restart[carrier];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
      register_old <= 1'b0;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        restarts[carrier] <= 0;
      end
    end else begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        if (regs_restart[carrier]) begin
          restarts[carrier] <= restarts[carrier] + 1;
        end
      end
      if (fifo_pop && shadow.size() != 0) begin
        register_old <= shadow_head_old;
        void'(shadow.pop_front());
      end else if (item_leave) begin
        register_old <= 1'b0;
      end
      if (push_fire) begin
        shadow.push_back('{item: carrier_resolver_item,
                         old:
                         regs_restart[push_carrier]
                         || (
                         carrier_resolver_item.tag.epoch != regs_state[push_carrier].epoch
                         ),
                         restarts: restarts[push_carrier]});
      end
    end
  end

  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      shadow_queued[carrier] = 0;
      shadow_old[carrier]    = 0;
    end
    for (int index = 0; index < shadow.size(); index++) begin
      shadow_queued[int'(CARRIER_INDEX_BITS'(shadow[index].item.tag.carrier))]++;
      if (entry_old(shadow[index])) begin
        shadow_old[int'(CARRIER_INDEX_BITS'(shadow[index].item.tag.carrier))]++;
      end
    end
    shadow_level    = shadow.size();
    shadow_head     = (shadow.size() != 0) ? shadow[0].item : '0;
    shadow_head_old = (shadow.size() != 0) && entry_old(shadow[0]);
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      shadow_idle[carrier] = (shadow_old[carrier] == 0) &&
          !(item_valid && (CARRIER_INDEX_BITS'(item.tag.carrier) == CARRIER_INDEX_BITS'(carrier)) &&
            (register_old || (item.tag.epoch != regs_state[carrier].epoch)));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Symbols leave the FIFO in order, and the stale mark matches the shadow
  a_fifo_order :
  assert property (fifo_pop |-> (shadow_level != 0) && (fifo_item == shadow_head));
  a_fifo_level :
  assert property (32'(fifo_level) == shadow_level);
  a_stale_mark :
  assert property (fifo_pop |-> pop_stale == shadow_head_old);

  // Ready comes from the level alone
  a_ready_level :
  assert property (carrier_resolver_ready == (32'(fifo_level) < SYMBOL_FIFO_DEPTH));

  // A waiting symbol enters the register in the clock after the last one left
  a_refill :
  assert property (fifo_valid && item_leave |=> item_valid && (item == $past(fifo_item)));
  a_register_holds :
  assert property (item_valid && !item_leave |=> item_valid && $stable(item));

  // A live symbol gives one code bit in every clock that the pipeline advances
  a_bit_each_clock :
  assert property (item_valid && item_live && pipeline_advance |-> bit_fire);

  // Symbols of an earlier epoch arrive ahead of the new epoch's, so the
  // counted entries are always the oldest of their carrier
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    a_old_in_order :
    assert property (push_fire && (push_carrier == CARRIER_INDEX_BITS'(c)) && !regs_restart[c] &&
                     (carrier_resolver_item.tag.epoch != regs_state[c].epoch) |->
                     shadow_old[c] == shadow_queued[c]);

    // Counts against the shadow, and the idle report exact
    a_queued_count :
    assert property (32'(queued_count[c]) == shadow_queued[c]);
    a_stale_count :
    assert property (!regs_restart[c] |-> 32'(stale_count[c]) == shadow_old[c]);
    a_idle_exact :
    assert property (front_regs_idle[c] == shadow_idle[c]);
  end

  // Queue depths for the coverage report
  c_fifo_half :
  cover property (32'(fifo_level) >= SYMBOL_FIFO_DEPTH / 2);
  c_stale_leaves :
  cover property (fifo_pop && pop_stale);

endmodule

bind svk_resolver_front svk_resolver_checker_front #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_front_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_state            (regs_state),
    .regs_restart          (regs_restart),
    .carrier_resolver_valid(carrier_resolver_valid),
    .carrier_resolver_ready(carrier_resolver_ready),
    .carrier_resolver_item (carrier_resolver_item),
    .fifo_valid            (fifo_valid),
    .fifo_pop              (fifo_pop),
    .fifo_item             (fifo_item),
    .fifo_level            (fifo_level),
    .pop_stale             (pop_stale),
    .queued_count          (queued_count),
    .stale_count           (stale_count),
    .item_valid            (item_valid),
    .item_leave            (item_leave),
    .item                  (item),
    .item_live             (item_live),
    .pipeline_advance      (pipeline_advance),
    .bit_fire              (bit_fire),
    .front_regs_idle       (front_regs_idle)
);
