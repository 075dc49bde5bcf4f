// ============================================================================
// cq_apb_checker.sv : APB4 slave protocol assertions
// ============================================================================

module cq_apb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        irq
);

  logic setup;
  logic access;
  logic complete;

  assign setup    = s_apb_psel & ~s_apb_penable;
  assign access   = s_apb_psel & s_apb_penable;
  assign complete = access & s_apb_pready;

  // ==========================================================================
  // Requester rules
  // ==========================================================================

  // The previous cycle is kept through reset, because a setup phase in the
  // last reset cycle may complete in the first cycle after it.
  logic [48:0] request;
  logic [48:0] request_q;
  logic        setup_q;
  logic        penable_q;

  assign request = {s_apb_paddr, s_apb_pwrite, s_apb_pwdata, s_apb_pstrb};

  always_ff @(posedge clk) begin
    request_q <= request;
    setup_q   <= setup;
    penable_q <= s_apb_penable;
  end

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel);

  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable && !penable_q |-> setup_q);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access && request == request_q);

  a_access_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !s_apb_pready |=> access && request == request_q);

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) complete |=> !s_apb_penable);

  // ==========================================================================
  // Completer rules
  // ==========================================================================

  // zero wait states, and no completion while in reset
  a_ready_level :
  assert property (@(posedge clk) s_apb_pready == rst_n);

  a_error_in_access :
  assert property (@(posedge clk) s_apb_pslverr |-> complete);

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) complete && !s_apb_pwrite |-> !$isunknown(
      s_apb_prdata
  ));

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq));

endmodule
