// ============================================================================
// cq_bp_ingest_checker.sv : syndrome handshake and ring invariants
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bp_ingest_checker #(
    parameter int CODE = 0,
    parameter int W    = `CQ_BP_W_DEFAULT(CODE),
    parameter int C    = `CQ_BP_C_DEFAULT(CODE)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           cfg_enable,
    input logic                           s_syn_tvalid,
    input logic                           s_syn_tready,
    input logic [`CQ_BP_CHECKS(CODE)-1:0] s_syn_tdata,
    input logic                           s_syn_tuser,
    input logic                           s_syn_tlast,
    input logic [  `CQ_BP_CNTW(W, C)-1:0] ring_count,
    input logic [                  W-1:0] ring_final,
    input logic                           rd_en,
    input logic [       `CQ_BP_RW(W)-1:0] rd_index,
    input logic [`CQ_BP_CHECKS(CODE)-1:0] rd_det,
    input logic                           rd_protocol,
    input logic                           free_valid,
    input logic [      `CQ_BP_RNW(W)-1:0] free_count,
    input logic                           ev_round,
    input logic                           ev_protocol
);

  // verilog_format: off
  localparam int M    = `CQ_BP_CHECKS(CODE);
  localparam int RING = `CQ_BP_RING(W, C);
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Shadow ring
  // ==========================================================================
  // An independent copy of the ring, kept from the handshake and the frees,
  // against which the reads and the occupancy are compared.

  logic [M-1:0] shadow_det     [RING];
  logic         shadow_final   [RING];
  logic         shadow_protocol[RING];
  logic [M-1:0] shadow_prev;
  int           shadow_head;
  int           shadow_tail;
  int           shadow_count;

  logic         accept;
  logic         closing;
  logic         mismatch;
  int           read_slot;
  logic [W-1:0] expected_final;

  assign accept    = s_syn_tvalid && s_syn_tready;
  assign closing   = s_syn_tuser || s_syn_tlast;
  assign mismatch  = s_syn_tuser != s_syn_tlast;
  assign read_slot = (shadow_head + int'(rd_index)) % RING;

  always_comb begin
    for (int slot = 0; slot < W; slot++) begin
      expected_final[slot] = (slot < shadow_count) && shadow_final[(shadow_head+slot)%RING];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_prev  <= '0;
      shadow_head  <= 0;
      shadow_tail  <= 0;
      shadow_count <= 0;
    end else begin
      if (accept) begin
        shadow_det[shadow_tail]      <= s_syn_tdata ^ shadow_prev;
        shadow_final[shadow_tail]    <= closing;
        shadow_protocol[shadow_tail] <= closing && mismatch;
        shadow_prev                  <= closing ? '0 : s_syn_tdata;
        shadow_tail                  <= (shadow_tail + 1) % RING;
      end
      if (free_valid) shadow_head <= (shadow_head + int'(free_count)) % RING;
      shadow_count <= shadow_count + int'(accept) - (free_valid ? int'(free_count) : 0);
    end
  end

  // ==========================================================================
  // Handshake
  // ==========================================================================

  a_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_syn_tready)
  else $error("s_syn_tready high in reset");

  a_ready_rule :
  assert property (s_syn_tready == (cfg_enable && int'(ring_count) < RING))
  else $error("s_syn_tready differs from enable and a free slot");

  a_ready_full :
  assert property (int'(ring_count) == RING |-> !s_syn_tready)
  else $error("s_syn_tready high with the ring full");

  a_valid_hold :
  assert property (s_syn_tvalid && !s_syn_tready |=> s_syn_tvalid)
  else $error("s_syn_tvalid dropped before acceptance");

  a_data_hold :
  assert property (s_syn_tvalid && !s_syn_tready |=> $stable(
      s_syn_tdata
  ) && $stable(
      s_syn_tuser
  ) && $stable(
      s_syn_tlast
  ))
  else $error("s_syn beat changed before acceptance");

  a_ev_round :
  assert property (ev_round == accept)
  else $error("ev_round differs from an accepted round");

  a_ev_protocol :
  assert property (ev_protocol == (accept && mismatch))
  else $error("ev_protocol differs from an accepted closing beat with one flag");

  // ==========================================================================
  // Ring safety
  // ==========================================================================

  a_count_bound :
  assert property (int'(ring_count) <= RING)
  else $error("ring holds more than W + 2C rounds");

  a_count_shadow :
  assert property (int'(ring_count) == shadow_count)
  else $error("ring count differs from the rounds written less the rounds freed");

  a_write_free_slot :
  assert property (accept |-> shadow_count < RING)
  else $error("round written into a held slot");

  a_free_held :
  assert property (free_valid |-> int'(free_count) >= 1 && int'(free_count) <= shadow_count)
  else $error("free of rounds that are not held");

  a_read_held :
  assert property (rd_en |-> int'(rd_index) < shadow_count)
  else $error("read of a slot that is not held");

  a_read_data :
  assert property (rd_en |-> rd_det == shadow_det[read_slot] &&
                   rd_protocol == shadow_protocol[read_slot])
  else $error("slot read differs from the detectors written");

  a_read_idle :
  assert property (!rd_en |-> rd_det == '0 && !rd_protocol)
  else $error("slot read data without rd_en");

  a_final_flags :
  assert property (ring_final == expected_final)
  else $error("ring_final differs from the final rounds held");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_bp_ingest_full :
  cover property (int'(ring_count) == RING && s_syn_tvalid);

  c_bp_ingest_write_and_free :
  cover property (accept && free_valid);

  c_bp_ingest_protocol :
  cover property (accept && mismatch);

endmodule
