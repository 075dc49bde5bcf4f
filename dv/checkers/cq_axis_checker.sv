// ============================================================================
// cq_axis_checker.sv : AXI4-Stream handshake and stability rules
// ============================================================================

module cq_axis_checker #(
    parameter int DATA_W = 32,
    parameter int USER_W = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser,
    input logic              tlast
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Handshake
  // ==========================================================================

  a_valid_known :
  assert property (!$isunknown(tvalid))
  else $error("tvalid is unknown outside reset");

  a_ready_known :
  assert property (tvalid |-> !$isunknown(tready))
  else $error("tready is unknown while tvalid is high");

  a_valid_held :
  assert property (tvalid && !tready |=> tvalid)
  else $error("tvalid dropped before tready");

  // ==========================================================================
  // Payload
  // ==========================================================================

  a_payload_known :
  assert property (tvalid |-> !$isunknown({tdata, tuser, tlast}))
  else $error("payload is unknown while tvalid is high");

  a_payload_stable :
  assert property (tvalid && !tready |=> $stable({tdata, tuser, tlast}))
  else $error("payload changed while stalled");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_transfer :
  cover property (tvalid && tready);

  c_stall :
  cover property (tvalid && !tready);

endmodule
