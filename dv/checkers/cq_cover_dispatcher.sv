// ============================================================================
// cq_cover_dispatcher.sv : window kind and dispatch cover points
// ============================================================================

module cq_cover_dispatcher #(
    parameter int D           = 17,
    parameter int NUM_ENGINES = 4,
    parameter int MAX_DEFECTS = 1024,
    parameter int RING_SLOTS  = 8
) (
    clk,
    rst_n,
    seg_open_valid,
    seg_open_seq,
    slot_free,
    desc_valid,
    desc_ready,
    desc_type,
    desc_rounds,
    desc_open_below,
    desc_open_above,
    desc_last,
    desc_reason,
    art_valid,
    art_ready,
    art_seq,
    art_invalid,
    art_below,
    art_above,
    windows_waiting,
    ring_occupancy
);

`include "cq_defs.vh"

  input logic                             clk;
  input logic                             rst_n;
  input logic                             seg_open_valid;
  input logic [SEQ_W-1:0]                 seg_open_seq;
  input logic [RING_SLOTS-1:0]            slot_free;
  input logic [NUM_ENGINES-1:0]           desc_valid;
  input logic [NUM_ENGINES-1:0]           desc_ready;
  input logic                             desc_type;
  input logic [WROUND_W-1:0]              desc_rounds;
  input logic                             desc_open_below;
  input logic                             desc_open_above;
  input logic                             desc_last;
  input logic [REASON_W-1:0]              desc_reason;
  input logic [NUM_ENGINES-1:0]           art_valid;
  input logic [NUM_ENGINES-1:0]           art_ready;
  input logic [NUM_ENGINES*SEQ_W-1:0]     art_seq;
  input logic [NUM_ENGINES-1:0]           art_invalid;
  input logic [NUM_ENGINES*NUM_STABS-1:0] art_below;
  input logic [NUM_ENGINES*NUM_STABS-1:0] art_above;
  input logic [3:0]                       windows_waiting;
  input logic [SLOT_W:0]                  ring_occupancy;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Descriptor taken by an idle engine
  // ==========================================================================
  logic taken, kind_a, kind_b, decoded;
  assign taken   = rst_n && |(desc_valid & desc_ready);
  assign kind_a  = taken && desc_type == WIN_A;
  assign kind_b  = taken && desc_type == WIN_B;
  assign decoded = desc_reason == '0;

  c_window_a_first :
  cover property (kind_a && decoded && !desc_open_below && desc_open_above);

  c_window_a_middle :
  cover property (kind_a && decoded && desc_open_below && desc_open_above);

  c_window_a_last :
  cover property (kind_a && decoded && desc_open_below && !desc_open_above);

  c_window_a_whole_experiment :
  cover property (kind_a && decoded && !desc_open_below && !desc_open_above && desc_rounds >= WROUND_W'(D));

  c_window_shorter_than_segment :
  cover property (kind_a && decoded && !desc_open_below && !desc_open_above && desc_rounds < WROUND_W'(D));

  c_window_b_middle :
  cover property (kind_b && decoded && !desc_last);

  c_window_b_last :
  cover property (kind_b && decoded && desc_last);

  c_window_b_one_round :
  cover property (kind_b && decoded && desc_rounds == WROUND_W'(1));

  c_reason_bank :
  cover property (taken && desc_reason[REASON_BANK]);

  c_reason_protocol :
  cover property (taken && desc_reason[REASON_PROTOCOL]);

  c_reason_neighbour :
  cover property (taken && desc_reason[REASON_NEIGHBOUR]);

  // ==========================================================================
  // Artificial vectors, per seam slot
  // ==========================================================================
  // A seam slot collects the above vector of the core before it and the
  // below vector of the core after it. Bits clear when the slot reopens.
  logic [RING_SLOTS-1:0] art_from_below_core, art_from_above_core;
  logic                  art_below_seen, art_above_seen, art_invalid_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      art_from_below_core <= '0;
      art_from_above_core <= '0;
    end else begin
      if (seg_open_valid) begin
        art_from_below_core[seg_open_seq[SLOT_W-1:0]] <= 1'b0;
        art_from_above_core[seg_open_seq[SLOT_W-1:0]] <= 1'b0;
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (art_valid[e] && art_ready[e] && !art_invalid[e]) begin
          if (art_above[e*NUM_STABS+:NUM_STABS] != '0) begin
            art_from_below_core[SLOT_W'(art_seq[e*SEQ_W+:SEQ_W] + 16'd1)] <= 1'b1;
          end
          if (art_below[e*NUM_STABS+:NUM_STABS] != '0) begin
            art_from_above_core[SLOT_W'(art_seq[e*SEQ_W+:SEQ_W] - 16'd1)] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    art_below_seen   = 1'b0;
    art_above_seen   = 1'b0;
    art_invalid_seen = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (art_valid[e] && art_ready[e]) begin
        art_invalid_seen = art_invalid_seen || art_invalid[e];
        if (!art_invalid[e]) begin
          art_below_seen = art_below_seen || art_below[e*NUM_STABS+:NUM_STABS] != '0;
          art_above_seen = art_above_seen || art_above[e*NUM_STABS+:NUM_STABS] != '0;
        end
      end
    end
  end

  c_art_below :
  cover property (rst_n && art_below_seen);

  c_art_above :
  cover property (rst_n && art_above_seen);

  c_art_invalid :
  cover property (rst_n && art_invalid_seen);

  c_art_both_sides_of_seam :
  cover property (rst_n && |(art_from_below_core & art_from_above_core));

  // ==========================================================================
  // Engine pool and ring
  // ==========================================================================
  logic rst_n_q, busy_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    busy_q  <= ring_occupancy != '0;
  end

  c_engines_busy_window_waiting :
  cover property (rst_n && desc_ready == '0 && windows_waiting != 4'd0);

  c_two_windows_waiting :
  cover property (rst_n && windows_waiting >= 4'd2);

  c_ring_full :
  cover property (rst_n && slot_free == '0);

  c_reset_dispatcher_busy :
  cover property (!rst_n && rst_n_q && busy_q);

endmodule

bind cq_dispatcher cq_cover_dispatcher #(
    .D          (D),
    .NUM_ENGINES(NUM_ENGINES),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_cover_dispatcher (
    .clk            (clk),
    .rst_n          (rst_n),
    .seg_open_valid (seg_open_valid),
    .seg_open_seq   (seg_open_seq),
    .slot_free      (slot_free),
    .desc_valid     (desc_valid),
    .desc_ready     (desc_ready),
    .desc_type      (desc_type),
    .desc_rounds    (desc_rounds),
    .desc_open_below(desc_open_below),
    .desc_open_above(desc_open_above),
    .desc_last      (desc_last),
    .desc_reason    (desc_reason),
    .art_valid      (art_valid),
    .art_ready      (art_ready),
    .art_seq        (art_seq),
    .art_invalid    (art_invalid),
    .art_below      (art_below),
    .art_above      (art_above),
    .windows_waiting(windows_waiting),
    .ring_occupancy (ring_occupancy)
);
