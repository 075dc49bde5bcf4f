// ============================================================================
// cq_ingest_checker.sv : syndrome ingest invariants
// ============================================================================

module cq_ingest_checker #(
    parameter int D           = 17,
    parameter int MAX_DEFECTS = 1024,
    parameter int RING_SLOTS  = 8
) (
    clk,
    rst_n,
    s_syn_tvalid,
    s_syn_tready,
    enable,
    slot_free,
    skid_count,
    skid_push,
    skid_pop,
    store_open_valid,
    store_open_slot,
    store_wr_valid,
    store_wr_slot,
    store_wr_round,
    store_wr_stab,
    seg_open_valid,
    seg_open_seq,
    seg_open_first,
    seg_open_index,
    seg_close_valid,
    seg_close_seq,
    seg_close_rounds
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [1:0] SKID_DEPTH = 2'd2;

  input logic clk;
  input logic rst_n;
  input logic s_syn_tvalid;
  input logic s_syn_tready;
  input logic enable;
  input logic [RING_SLOTS-1:0] slot_free;
  input logic [1:0] skid_count;
  input logic skid_push;
  input logic skid_pop;
  input logic store_open_valid;
  input logic [SLOT_W-1:0] store_open_slot;
  input logic store_wr_valid;
  input logic [SLOT_W-1:0] store_wr_slot;
  input logic [SROUND_W-1:0] store_wr_round;
  input logic [STAB_W-1:0] store_wr_stab;
  input logic seg_open_valid;
  input logic [SEQ_W-1:0] seg_open_seq;
  input logic seg_open_first;
  input logic [SEGIDX_W-1:0] seg_open_index;
  input logic seg_close_valid;
  input logic [SEQ_W-1:0] seg_close_seq;
  input logic [SROUND_W-1:0] seg_close_rounds;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Segment tracking
  // ==========================================================================
  // Within one cycle the events are taken in the order close, open, write.

  logic [RING_SLOTS-1:0] slot_free_q;
  logic                  seg_live;
  logic [     SEQ_W-1:0] live_seq;
  logic                  live_admitted;
  logic                  wr_seen;
  logic [  SROUND_W-1:0] last_round;
  logic [    STAB_W-1:0] last_stab;
  logic                  seq_seen;
  logic [     SEQ_W-1:0] last_open_seq;

  logic                  live_now;
  logic [     SEQ_W-1:0] seq_now;
  logic                  admitted_now;
  logic                  ascending;

  assign live_now = seg_open_valid | (seg_live & ~seg_close_valid);
  assign seq_now = seg_open_valid ? seg_open_seq : live_seq;
  assign admitted_now = seg_open_valid ? slot_free_q[seg_open_seq[SLOT_W-1:0]] : live_admitted;
  assign ascending    = !wr_seen || seg_open_valid || (store_wr_round > last_round) ||
                        (store_wr_round == last_round && store_wr_stab > last_stab);

  always_ff @(posedge clk) begin
    slot_free_q <= slot_free;
    if (!rst_n) begin
      seg_live      <= 1'b0;
      live_seq      <= '0;
      live_admitted <= 1'b0;
      wr_seen       <= 1'b0;
      last_round    <= '0;
      last_stab     <= '0;
      seq_seen      <= 1'b0;
      last_open_seq <= '0;
    end else begin
      seg_live      <= live_now;
      live_seq      <= seq_now;
      live_admitted <= admitted_now;
      if (seg_open_valid) begin
        wr_seen       <= 1'b0;
        seq_seen      <= 1'b1;
        last_open_seq <= seg_open_seq;
      end
      if (store_wr_valid) begin
        wr_seen    <= 1'b1;
        last_round <= store_wr_round;
        last_stab  <= store_wr_stab;
      end
    end
  end

  // ==========================================================================
  // Skid buffer
  // ==========================================================================

  a_skid_bound :
  assert property (skid_count <= SKID_DEPTH)
  else $error("skid buffer holds more than two rounds");

  a_skid_overflow :
  assert property (!(skid_push && !skid_pop && skid_count == SKID_DEPTH))
  else $error("skid buffer overflow");

  a_skid_underflow :
  assert property (!(skid_pop && skid_count == 0))
  else $error("skid buffer underflow");

  a_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_syn_tready)
  else $error("s_syn_tready high in reset");

  a_ready_enable :
  assert property (!enable |-> !s_syn_tready)
  else $error("s_syn_tready high with enable low");

  // ==========================================================================
  // Segment events
  // ==========================================================================

  a_store_open :
  assert property (store_open_valid == seg_open_valid &&
                   (!seg_open_valid || store_open_slot == seg_open_seq[SLOT_W-1:0]))
  else $error("store open does not match segment open");

  a_open_admitted :
  assert property (seg_open_valid |-> slot_free_q[seg_open_seq[SLOT_W-1:0]])
  else $error("segment opened in a slot that was not free");

  a_open_nested :
  assert property (seg_open_valid |-> !(seg_live && !seg_close_valid))
  else $error("segment opened while another is open");

  a_open_seq :
  assert property (seg_open_valid && seq_seen |-> seg_open_seq == last_open_seq + 1'b1)
  else $error("sequence number skipped");

  a_open_first :
  assert property (seg_open_valid && seg_open_first |-> seg_open_index == '0)
  else $error("first segment with a nonzero index");

  a_close_live :
  assert property (seg_close_valid |-> seg_live && seg_close_seq == live_seq)
  else $error("close without an open segment of that sequence");

  a_close_rounds :
  assert property (seg_close_valid |-> int'(seg_close_rounds) >= 1 && int'(seg_close_rounds) <= D)
  else $error("segment round count out of range");

  // ==========================================================================
  // Store writes
  // ==========================================================================

  a_write_open :
  assert property (store_wr_valid |-> live_now && store_wr_slot == seq_now[SLOT_W-1:0])
  else $error("store write outside an open segment");

  a_write_admitted :
  assert property (store_wr_valid |-> admitted_now)
  else $error("store write into a slot that was not free at admission");

  a_write_ascending :
  assert property (store_wr_valid |-> ascending)
  else $error("store writes out of order");

  a_write_range :
  assert property (store_wr_valid |-> int'(store_wr_round) < D && int'(store_wr_stab) < NUM_STABS)
  else $error("store write field out of range");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_skid_full :
  cover property (skid_count == SKID_DEPTH);

  c_slot_wait :
  cover property (s_syn_tvalid && !s_syn_tready && enable && slot_free == '0);

  c_back_to_back :
  cover property (store_wr_valid ##1 store_wr_valid ##1 store_wr_valid);

endmodule
