// ============================================================================
// cq_bp_regs_checker.sv : APB4 completer rules and register ranges
// ============================================================================

module cq_bp_regs_checker #(
    parameter int I_MAX = 34
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        cfg_enable,
    input logic        cfg_osd_enable,
    input logic [ 6:0] cfg_llr_data,
    input logic [ 6:0] cfg_llr_meas,
    input logic [ 5:0] cfg_limit,
    input logic [ 2:0] cfg_scale,
    input logic        irq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic access;
  logic complete;

  assign access   = s_apb_psel & s_apb_penable;
  assign complete = access & s_apb_pready;

  // ==========================================================================
  // Completer rules
  // ==========================================================================

  // zero wait states outside reset, and no completion in reset
  a_ready_level :
  assert property (@(posedge clk) disable iff (1'b0) s_apb_pready == rst_n)
  else $error("pready is not low exactly in reset");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (1'b0) s_apb_pslverr |-> complete)
  else $error("pslverr outside a completing access phase");

  a_rdata_known :
  assert property (complete && !s_apb_pwrite |-> !$isunknown(s_apb_prdata))
  else $error("read data unknown");

  a_rdata_quiet :
  assert property (!(complete && !s_apb_pwrite) |-> s_apb_prdata == '0)
  else $error("read data driven outside a read");

  a_read_mapped_no_error :
  assert property (complete && !s_apb_pwrite && s_apb_paddr <= 12'h04C &&
                   s_apb_paddr[1:0] == 2'b00 |-> !s_apb_pslverr)
  else $error("read of a mapped register answered with pslverr");

  a_irq_known :
  assert property (!$isunknown(irq))
  else $error("irq unknown outside reset");

  // ==========================================================================
  // Settings
  // ==========================================================================

  a_settings_known :
  assert property (!$isunknown(
      {cfg_enable, cfg_osd_enable, cfg_llr_data, cfg_llr_meas, cfg_limit, cfg_scale}
  ))
  else $error("settings unknown outside reset");

  a_llr_range :
  assert property (cfg_llr_data != '0 && cfg_llr_meas != '0)
  else $error("an LLR setting is zero");

  a_limit_nonzero :
  assert property (cfg_limit != '0)
  else $error("iteration limit zero");

  // a 6-bit limit cannot pass 63, so the upper bound is checked below it
  if (I_MAX < 63) begin : g_limit_top
    a_limit_top :
    assert property (cfg_limit <= 6'(I_MAX))
    else $error("iteration limit above %0d", I_MAX);
  end

  a_scale_range :
  assert property (cfg_scale <= 3'd4)
  else $error("scale setting above 4");

  a_refused_write_no_effect :
  assert property (s_apb_pslverr && s_apb_pwrite |=> $stable(
      {cfg_enable, cfg_osd_enable, cfg_llr_data, cfg_llr_meas, cfg_limit, cfg_scale}
  ))
  else $error("a refused write changed a setting");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_bp_regs_refused_write :
  cover property (s_apb_pslverr && s_apb_pwrite);

  c_bp_regs_bad_address :
  cover property (s_apb_pslverr && !s_apb_pwrite);

  c_bp_regs_irq :
  cover property (irq);

endmodule
