// ============================================================================
// svk_top_apb_checker.sv : APB4 protocol assertions at the top
// ============================================================================

module svk_top_apb_checker (
  input logic        clk,
  input logic        rst_n,
  input logic        apb_psel,
  input logic        apb_penable,
  input logic        apb_pwrite,
  input logic [15:0] apb_paddr,
  input logic [31:0] apb_pwdata,
  input logic [3:0]  apb_pstrb,
  input logic [31:0] apb_prdata,
  input logic        apb_pready,
  input logic        apb_pslverr
);

  logic access_phase;
  logic transfer_done;

  assign access_phase  = apb_psel && apb_penable;
  assign transfer_done = access_phase && apb_pready;

  // --------------------------------------------------------------------------
  // Slave outputs in reset
  // --------------------------------------------------------------------------
  property p_quiet_in_reset;
    @(posedge clk) !rst_n |-> !apb_pready && !apb_pslverr && apb_prdata == '0;
  endproperty
  a_quiet_in_reset: assert property (p_quiet_in_reset)
    else $error("apb: PREADY, PSLVERR or PRDATA active in reset");

  // --------------------------------------------------------------------------
  // Known values after reset
  // --------------------------------------------------------------------------
  a_select_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({apb_psel, apb_penable}))
    else $error("apb: PSEL or PENABLE unknown");

  a_response_known: assert property (@(posedge clk) disable iff (!rst_n)
    access_phase |-> !$isunknown({apb_pready, apb_pslverr}))
    else $error("apb: PREADY or PSLVERR unknown in the access phase");

  a_read_data_known: assert property (@(posedge clk) disable iff (!rst_n)
    transfer_done && !apb_pwrite |-> !$isunknown(apb_prdata))
    else $error("apb: PRDATA unknown at the end of a read");

  // --------------------------------------------------------------------------
  // Master sequencing
  // --------------------------------------------------------------------------
  a_setup_then_access: assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable)
    else $error("apb: setup phase not followed by an access phase");

  a_enable_needs_select: assert property (@(posedge clk) disable iff (!rst_n)
    apb_penable |-> apb_psel)
    else $error("apb: PENABLE without PSEL");

  a_stable_while_waiting: assert property (@(posedge clk) disable iff (!rst_n)
    access_phase && !apb_pready |=>
      access_phase && $stable({apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb}))
    else $error("apb: request changed during wait states");

  a_release_after_done: assert property (@(posedge clk) disable iff (!rst_n)
    transfer_done |=> !apb_penable)
    else $error("apb: PENABLE held after the transfer completed");

  // --------------------------------------------------------------------------
  // Slave response rules
  // --------------------------------------------------------------------------
  a_ready_only_in_access: assert property (@(posedge clk) disable iff (!rst_n)
    apb_pready |-> access_phase)
    else $error("apb: PREADY outside an access phase");

  a_error_only_with_ready: assert property (@(posedge clk) disable iff (!rst_n)
    apb_pslverr |-> transfer_done)
    else $error("apb: PSLVERR without PREADY");

  a_first_access_waits: assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> !apb_pready)
    else $error("apb: first access cycle is not a wait state");

  a_read_data_zero_when_idle: assert property (@(posedge clk) disable iff (!rst_n)
    !(transfer_done && !apb_pwrite) |-> apb_prdata == '0)
    else $error("apb: PRDATA not zero outside a completing read");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_read_okay:   cover property (@(posedge clk) transfer_done && !apb_pwrite && !apb_pslverr);
  c_write_okay:  cover property (@(posedge clk) transfer_done && apb_pwrite && !apb_pslverr);
  c_write_error: cover property (@(posedge clk) transfer_done && apb_pwrite && apb_pslverr);
  c_read_error:  cover property (@(posedge clk) transfer_done && !apb_pwrite && apb_pslverr);

endmodule
