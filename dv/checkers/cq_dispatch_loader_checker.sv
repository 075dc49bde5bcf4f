// ============================================================================
// cq_dispatch_loader_checker.sv : loader pipeline and vector flag assertions
// ============================================================================

module cq_dispatch_loader_checker #(
    parameter integer NUM_STABS  = 144,
    parameter integer GROUP_W    = 16,
    parameter integer NUM_GROUPS = 9,
    parameter integer FIFO_DEPTH = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [NUM_GROUPS*GROUP_W-1:0] vector_reg,
    input logic [        NUM_GROUPS-1:0] group_any_reg,
    input logic                          stage_valid_reg,
    input logic                          return_valid_reg,
    input logic                          return_read,
    input logic                          return_data_valid_reg,
    input logic [                   2:0] fifo_count_reg
);

  localparam integer VECTOR_W = NUM_GROUPS * GROUP_W;

  // --------------------------------------------------------------------------
  // Vector search flags
  // --------------------------------------------------------------------------
  generate
    for (genvar group = 0; group < NUM_GROUPS; group++) begin : gen_group
      group_flag_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
                       group_any_reg[group] == |vector_reg[group*GROUP_W+:GROUP_W]);
    end

    if (VECTOR_W > NUM_STABS) begin : gen_pad
      vector_pad_zero :
      assert property (@(posedge clk) disable iff (!rst_n) vector_reg[VECTOR_W-1:NUM_STABS] == '0);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Pipeline
  // --------------------------------------------------------------------------
  fifo_claim_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(fifo_count_reg) + 32'(stage_valid_reg) + 32'(return_valid_reg) <= FIFO_DEPTH);

  return_has_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   return_valid_reg && return_read |-> return_data_valid_reg);

endmodule
