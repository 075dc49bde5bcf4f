// ============================================================================
// cq_cover_units.sv : ingest, store, reorder and frame output cover points
// ============================================================================

// ============================================================================
// Ingest
// ============================================================================
module cq_cover_ingest #(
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
    seg_open_valid,
    seg_close_valid,
    seg_close_protocol
);

`include "cq_defs.vh"

  input logic                  clk;
  input logic                  rst_n;
  input logic                  s_syn_tvalid;
  input logic                  s_syn_tready;
  input logic                  enable;
  input logic [RING_SLOTS-1:0] slot_free;
  input logic                  seg_open_valid;
  input logic                  seg_close_valid;
  input logic                  seg_close_protocol;

  default clocking cb @(posedge clk);
  endclocking

  logic rst_n_q, segment_open, segment_open_q;

  always_ff @(posedge clk) begin
    rst_n_q        <= rst_n;
    segment_open_q <= segment_open;
    if (!rst_n) segment_open <= 1'b0;
    else if (seg_open_valid) segment_open <= 1'b1;
    else if (seg_close_valid) segment_open <= 1'b0;
  end

  c_ring_full_syn_stalled :
  cover property (rst_n && s_syn_tvalid && !s_syn_tready && enable && slot_free == '0);

  c_close_protocol :
  cover property (rst_n && seg_close_valid && seg_close_protocol);

  c_reset_ingest_busy :
  cover property (!rst_n && rst_n_q && segment_open_q);

endmodule

// ============================================================================
// Defect store
// ============================================================================
module cq_cover_store #(
    parameter int D           = 17,
    parameter int MAX_DEFECTS = 1024,
    parameter int RING_SLOTS  = 8
) (
    clk,
    rst_n,
    wr_valid,
    rd_valid,
    bank_count,
    bank_overflow
);

`include "cq_defs.vh"

  input logic                           clk;
  input logic                           rst_n;
  input logic                           wr_valid;
  input logic                           rd_valid;
  input logic [RING_SLOTS*DCOUNT_W-1:0] bank_count;
  input logic [RING_SLOTS-1:0]          bank_overflow;

  default clocking cb @(posedge clk);
  endclocking

  logic rst_n_q, busy_q, at_limit;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    busy_q  <= wr_valid || rd_valid;
  end

  always_comb begin
    at_limit = 1'b0;
    for (int s = 0; s < RING_SLOTS; s++) begin
      at_limit = at_limit || (bank_count[s*DCOUNT_W+:DCOUNT_W] == DCOUNT_W'(MAX_DEFECTS) && !bank_overflow[s]);
    end
  end

  c_bank_at_limit :
  cover property (rst_n && at_limit);

  c_bank_overflow :
  cover property (rst_n && |bank_overflow);

  c_reset_store_busy :
  cover property (!rst_n && rst_n_q && busy_q);

endmodule

// ============================================================================
// Commit reorder
// ============================================================================
module cq_cover_reorder #(
    parameter int D           = 17,
    parameter int NUM_ENGINES = 4,
    parameter int MAX_DEFECTS = 1024,
    parameter int RING_SLOTS  = 8
) (
    clk,
    rst_n,
    res_valid,
    res_ready,
    res_seq,
    head_valid
);

`include "cq_defs.vh"

  input logic                         clk;
  input logic                         rst_n;
  input logic [NUM_ENGINES-1:0]       res_valid;
  input logic [NUM_ENGINES-1:0]       res_ready;
  input logic [NUM_ENGINES*SEQ_W-1:0] res_seq;
  input logic                         head_valid;

  default clocking cb @(posedge clk);
  endclocking

  // Newest sequence number finished so far, modulo 2^16
  logic [NUM_ENGINES-1:0] valid_q, taken_q;
  logic [SEQ_W-1:0]       newest, newest_next;
  logic                   any_finished, any_next, behind;
  logic                   rst_n_q, busy_q;

  always_comb begin
    newest_next = newest;
    any_next    = any_finished;
    behind      = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (res_valid[e] && (!valid_q[e] || taken_q[e])) begin
        if (any_next && res_seq[e*SEQ_W+:SEQ_W] != newest_next &&
            16'(newest_next - res_seq[e*SEQ_W+:SEQ_W]) < 16'h8000) begin
          behind = 1'b1;
        end else begin
          newest_next = res_seq[e*SEQ_W+:SEQ_W];
        end
        any_next = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    busy_q  <= head_valid;
    if (!rst_n) begin
      valid_q      <= '0;
      taken_q      <= '0;
      newest       <= '0;
      any_finished <= 1'b0;
    end else begin
      valid_q      <= res_valid;
      taken_q      <= res_valid & res_ready;
      newest       <= newest_next;
      any_finished <= any_next;
    end
  end

  c_engine_finished_out_of_order :
  cover property (rst_n && behind);

  c_reset_reorder_busy :
  cover property (!rst_n && rst_n_q && busy_q);

endmodule

// ============================================================================
// Frame output
// ============================================================================
module cq_cover_frame_out #(
    parameter int D           = 17,
    parameter int MAX_DEFECTS = 1024,
    parameter int RING_SLOTS  = 8
) (
    clk,
    rst_n,
    head_last,
    head_reason,
    head_commit
);

`include "cq_defs.vh"

  input logic                clk;
  input logic                rst_n;
  input logic                head_last;
  input logic [REASON_W-1:0] head_reason;
  input logic                head_commit;

  default clocking cb @(posedge clk);
  endclocking

  // Previous committed segment ended its experiment, and whether it was valid
  logic previous_last, previous_invalid, any_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_last    <= 1'b0;
      previous_invalid <= 1'b0;
      any_commit       <= 1'b0;
    end else if (head_commit) begin
      previous_last    <= head_last;
      previous_invalid <= head_reason != '0;
      any_commit       <= 1'b1;
    end
  end

  c_invalid_last_then_valid_first :
  cover property (rst_n && head_commit && any_commit && previous_last && previous_invalid && head_reason == '0);

  c_valid_last_then_invalid_first :
  cover property (rst_n && head_commit && any_commit && previous_last && !previous_invalid && head_reason != '0);

  c_neighbour_committed :
  cover property (rst_n && head_commit && head_reason[REASON_NEIGHBOUR]);

endmodule

// ============================================================================
// Binds
// ============================================================================
bind cq_syn_ingest cq_cover_ingest #(
    .D          (D),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_cover_ingest (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_syn_tvalid      (s_syn_tvalid),
    .s_syn_tready      (s_syn_tready),
    .enable            (enable),
    .slot_free         (slot_free),
    .seg_open_valid    (seg_open_valid),
    .seg_close_valid   (seg_close_valid),
    .seg_close_protocol(seg_close_protocol)
);

bind cq_defect_store cq_cover_store #(
    .D          (D),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_cover_store (
    .clk          (clk),
    .rst_n        (rst_n),
    .wr_valid     (wr_valid),
    .rd_valid     (rd_valid),
    .bank_count   (bank_count),
    .bank_overflow(bank_overflow)
);

bind cq_commit_reorder cq_cover_reorder #(
    .D          (D),
    .NUM_ENGINES(NUM_ENGINES),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_cover_reorder (
    .clk       (clk),
    .rst_n     (rst_n),
    .res_valid (res_valid),
    .res_ready (res_ready),
    .res_seq   (res_seq),
    .head_valid(head_valid)
);

bind cq_frame_out cq_cover_frame_out #(
    .D          (D),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_cover_frame_out (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_last  (head_last),
    .head_reason(head_reason),
    .head_commit(head_commit)
);
