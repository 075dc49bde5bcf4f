// ============================================================================
// cq_syn_ingest.v : syndrome rounds to ordered defect writes
// ============================================================================

module cq_syn_ingest #(
    parameter integer D           = 17,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    s_syn_tvalid,
    s_syn_tready,
    s_syn_tdata,
    s_syn_tuser,
    s_syn_tlast,
    enable,
    weight_s,
    weight_t,
    slot_free,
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
    seg_open_ws,
    seg_open_wt,
    seg_close_valid,
    seg_close_seq,
    seg_close_rounds,
    seg_close_last,
    seg_close_protocol
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  // compressor chunks of at most 16 stabilizers
  localparam integer CHUNK_LOG = (STAB_W < 4) ? STAB_W : 4;
  localparam integer CHUNK_W = 1 << CHUNK_LOG;
  localparam integer NUM_CHUNKS = (NUM_STABS + CHUNK_W - 1) / CHUNK_W;
  localparam integer PAD_W = NUM_CHUNKS * CHUNK_W;

  // skid entry {weight_t, weight_s, tlast, tuser, tdata}
  localparam integer ENTRY_W = NUM_STABS + 2 + 2 * WEIGHT_W;
  localparam integer ENTRY_USER = NUM_STABS;
  localparam integer ENTRY_LAST = NUM_STABS + 1;
  localparam integer ENTRY_WS = NUM_STABS + 2;
  localparam integer ENTRY_WT = NUM_STABS + 2 + WEIGHT_W;

  localparam integer LAST_ROUND_NUM = SEG_ROUNDS - 1;
  localparam [SROUND_W-1:0] LAST_ROUND = LAST_ROUND_NUM[SROUND_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================

  input clk;
  input rst_n;

  // syndrome rounds
  input s_syn_tvalid;
  output s_syn_tready;
  input [NUM_STABS-1:0] s_syn_tdata;
  input s_syn_tuser;
  input s_syn_tlast;

  // configuration
  input enable;
  input [WEIGHT_W-1:0] weight_s;
  input [WEIGHT_W-1:0] weight_t;
  input [RING_SLOTS-1:0] slot_free;

  // defect store
  output store_open_valid;
  output [SLOT_W-1:0] store_open_slot;
  output store_wr_valid;
  output [SLOT_W-1:0] store_wr_slot;
  output [SROUND_W-1:0] store_wr_round;
  output [STAB_W-1:0] store_wr_stab;

  // segment events
  output seg_open_valid;
  output [SEQ_W-1:0] seg_open_seq;
  output seg_open_first;
  output [SEGIDX_W-1:0] seg_open_index;
  output [WEIGHT_W-1:0] seg_open_ws;
  output [WEIGHT_W-1:0] seg_open_wt;
  output seg_close_valid;
  output [SEQ_W-1:0] seg_close_seq;
  output [SROUND_W-1:0] seg_close_rounds;
  output seg_close_last;
  output seg_close_protocol;

  // ==========================================================================
  // Two-round skid buffer
  // ==========================================================================
  // Ready is decoded from the occupancy register, so a stalled compressor
  // never reaches s_syn_tready in the same cycle.

  reg  [ENTRY_W-1:0] skid_entry  [0:1];
  reg                skid_wr_ptr;
  reg                skid_rd_ptr;
  reg  [        1:0] skid_count;

  wire               skid_push;
  wire               skid_pop;
  wire               skid_valid;
  wire [ENTRY_W-1:0] skid_head;

  assign s_syn_tready = rst_n & enable & ~skid_count[1];
  assign skid_push    = s_syn_tvalid & s_syn_tready;
  assign skid_valid   = |skid_count;
  assign skid_head    = skid_entry[skid_rd_ptr];

  always @(posedge clk) begin
    if (skid_push) begin
      skid_entry[skid_wr_ptr] <= {weight_t, weight_s, s_syn_tlast, s_syn_tuser, s_syn_tdata};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_wr_ptr <= 1'b0;
      skid_rd_ptr <= 1'b0;
      skid_count  <= 2'd0;
    end else begin
      if (skid_push) skid_wr_ptr <= ~skid_wr_ptr;
      if (skid_pop) skid_rd_ptr <= ~skid_rd_ptr;
      case ({
        skid_push, skid_pop
      })
        2'b10:   skid_count <= skid_count + 2'd1;
        2'b01:   skid_count <= skid_count - 2'd1;
        default: skid_count <= skid_count;
      endcase
    end
  end

  // head fields
  wire [NUM_STABS-1:0] head_data;
  wire                 head_user;
  wire                 head_last;
  wire [ WEIGHT_W-1:0] head_ws;
  wire [ WEIGHT_W-1:0] head_wt;
  wire                 head_final;

  assign head_data  = skid_head[NUM_STABS-1:0];
  assign head_user  = skid_head[ENTRY_USER];
  assign head_last  = skid_head[ENTRY_LAST];
  assign head_ws    = skid_head[ENTRY_WS+:WEIGHT_W];
  assign head_wt    = skid_head[ENTRY_WT+:WEIGHT_W];
  assign head_final = head_user | head_last;

  // ==========================================================================
  // Round sequencing and slot admission
  // ==========================================================================

  // next round to load
  reg  [  SROUND_W-1:0] next_round;
  reg  [  SEGIDX_W-1:0] next_index;
  reg  [     SEQ_W-1:0] next_seq;
  reg                   exp_start;
  reg  [ NUM_STABS-1:0] prev_round;

  // weights of the running experiment
  reg  [  WEIGHT_W-1:0] exp_ws;
  reg  [  WEIGHT_W-1:0] exp_wt;

  // round in the compressor
  reg  [     PAD_W-1:0] pending;
  reg  [NUM_CHUNKS-1:0] chunk_live;
  reg                   close_pending;
  reg  [  SROUND_W-1:0] cur_round;
  reg  [     SEQ_W-1:0] cur_seq;
  reg                   cur_last;
  reg                   cur_protocol;

  wire                  compress_idle;
  wire                  close_now;
  wire                  seg_start;
  wire                  seg_end;
  wire                  slot_ok;
  wire                  round_load;

  assign compress_idle = ~|chunk_live;
  assign close_now     = compress_idle & close_pending;
  assign seg_start     = (next_round == {SROUND_W{1'b0}});
  assign seg_end       = head_final | (next_round == LAST_ROUND);
  assign slot_ok       = slot_free[next_seq[SLOT_W-1:0]];

  // A closing round holds off the next load for one cycle so that the close
  // and the following open never share a cycle.
  assign round_load    = skid_valid & compress_idle & ~close_pending & (~seg_start | slot_ok);
  assign skid_pop      = round_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_round    <= {SROUND_W{1'b0}};
      next_index    <= {SEGIDX_W{1'b0}};
      next_seq      <= {SEQ_W{1'b0}};
      exp_start     <= 1'b1;
      prev_round    <= {NUM_STABS{1'b0}};
      exp_ws        <= {WEIGHT_W{1'b0}};
      exp_wt        <= {WEIGHT_W{1'b0}};
      close_pending <= 1'b0;
      cur_round     <= {SROUND_W{1'b0}};
      cur_seq       <= {SEQ_W{1'b0}};
      cur_last      <= 1'b0;
      cur_protocol  <= 1'b0;
    end else if (round_load) begin
      cur_round     <= next_round;
      cur_last      <= head_final;
      cur_protocol  <= head_user ^ head_last;
      close_pending <= seg_end;

      if (seg_start) begin
        cur_seq  <= next_seq;
        next_seq <= next_seq + 1'b1;
      end

      if (exp_start) begin
        exp_ws <= head_ws;
        exp_wt <= head_wt;
      end

      if (head_final) begin
        next_round <= {SROUND_W{1'b0}};
        next_index <= {SEGIDX_W{1'b0}};
        exp_start  <= 1'b1;
        prev_round <= {NUM_STABS{1'b0}};
      end else begin
        exp_start  <= 1'b0;
        prev_round <= head_data;
        if (next_round == LAST_ROUND) begin
          next_round <= {SROUND_W{1'b0}};
          next_index <= next_index + 1'b1;
        end else begin
          next_round <= next_round + 1'b1;
        end
      end
    end else if (close_now) begin
      close_pending <= 1'b0;
    end
  end

  // ==========================================================================
  // Detectors
  // ==========================================================================

  wire [PAD_W-1:0] detectors;
  wire [NUM_CHUNKS-1:0] detector_chunks;

  generate
    if (PAD_W > NUM_STABS) begin : g_pad
      assign detectors = {{(PAD_W - NUM_STABS) {1'b0}}, head_data ^ prev_round};
    end else begin : g_nopad
      assign detectors = head_data ^ prev_round;
    end
  endgenerate

  genvar chunk;
  generate
    for (chunk = 0; chunk < NUM_CHUNKS; chunk = chunk + 1) begin : g_chunk_any
      assign detector_chunks[chunk] = |detectors[chunk*CHUNK_W+:CHUNK_W];
    end
  endgenerate

  // ==========================================================================
  // Compressor
  // ==========================================================================
  // Find-first-set in two short levels: the lowest live chunk, then the
  // lowest bit inside it. The live-chunk mask is cleared together with the
  // last bit of a chunk, so empty chunks cost no cycles.

  wire    [NUM_CHUNKS-1:0] chunk_pick;
  reg     [   CHUNK_W-1:0] chunk_bits;
  wire    [   CHUNK_W-1:0] bit_pick;
  wire    [   CHUNK_W-1:0] chunk_rest;
  wire                     chunk_clear;
  reg     [    STAB_W-1:0] pick_stab;

  integer                  c;
  integer                  b;
  /* verilator lint_off UNUSEDSIGNAL */
  integer                  code;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chunk_pick  = chunk_live & (~chunk_live + 1'b1);
  assign bit_pick    = chunk_bits & (~chunk_bits + 1'b1);
  assign chunk_rest  = chunk_bits & ~bit_pick;
  assign chunk_clear = ~|chunk_rest;

  always @(*) begin
    chunk_bits = {CHUNK_W{1'b0}};
    for (c = 0; c < NUM_CHUNKS; c = c + 1) begin
      chunk_bits = chunk_bits | (pending[c*CHUNK_W+:CHUNK_W] & {CHUNK_W{chunk_pick[c]}});
    end
  end

  // stabilizer code {chunk, bit}
  always @(*) begin
    pick_stab = {STAB_W{1'b0}};
    for (c = 0; c < NUM_CHUNKS; c = c + 1) begin
      code = c * CHUNK_W;
      if (chunk_pick[c]) pick_stab = pick_stab | code[STAB_W-1:0];
    end
    for (b = 0; b < CHUNK_W; b = b + 1) begin
      code = b;
      if (bit_pick[b]) pick_stab = pick_stab | code[STAB_W-1:0];
    end
  end

  // pending bits
  always @(posedge clk) begin
    if (round_load) begin
      pending <= detectors;
    end else begin
      for (c = 0; c < NUM_CHUNKS; c = c + 1) begin
        if (chunk_pick[c]) pending[c*CHUNK_W+:CHUNK_W] <= chunk_rest;
      end
    end
  end

  // live chunks
  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_live <= {NUM_CHUNKS{1'b0}};
    end else if (round_load) begin
      chunk_live <= detector_chunks;
    end else begin
      chunk_live <= chunk_live & ~(chunk_pick &{NUM_CHUNKS{chunk_clear}});
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  reg                wr_valid_q;
  reg [  SLOT_W-1:0] wr_slot_q;
  reg [SROUND_W-1:0] wr_round_q;
  reg [  STAB_W-1:0] wr_stab_q;

  reg                open_valid_q;
  reg [   SEQ_W-1:0] open_seq_q;
  reg                open_first_q;
  reg [SEGIDX_W-1:0] open_index_q;
  reg [WEIGHT_W-1:0] open_ws_q;
  reg [WEIGHT_W-1:0] open_wt_q;

  reg                close_valid_q;
  reg [   SEQ_W-1:0] close_seq_q;
  reg [SROUND_W-1:0] close_rounds_q;
  reg                close_last_q;
  reg                close_protocol_q;

  // valids
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_q    <= 1'b0;
      open_valid_q  <= 1'b0;
      close_valid_q <= 1'b0;
    end else begin
      wr_valid_q    <= ~compress_idle;
      open_valid_q  <= round_load & seg_start;
      close_valid_q <= close_now;
    end
  end

  // store write
  always @(posedge clk) begin
    if (!compress_idle) begin
      wr_slot_q  <= cur_seq[SLOT_W-1:0];
      wr_round_q <= cur_round;
      wr_stab_q  <= pick_stab;
    end
  end

  // segment open
  always @(posedge clk) begin
    if (round_load & seg_start) begin
      open_seq_q   <= next_seq;
      open_first_q <= exp_start;
      open_index_q <= next_index;
      open_ws_q    <= exp_start ? head_ws : exp_ws;
      open_wt_q    <= exp_start ? head_wt : exp_wt;
    end
  end

  // segment close
  always @(posedge clk) begin
    if (close_now) begin
      close_seq_q      <= cur_seq;
      close_rounds_q   <= cur_round + 1'b1;
      close_last_q     <= cur_last;
      close_protocol_q <= cur_protocol;
    end
  end

  assign store_open_valid   = open_valid_q;
  assign store_open_slot    = open_seq_q[SLOT_W-1:0];
  assign store_wr_valid     = wr_valid_q;
  assign store_wr_slot      = wr_slot_q;
  assign store_wr_round     = wr_round_q;
  assign store_wr_stab      = wr_stab_q;

  assign seg_open_valid     = open_valid_q;
  assign seg_open_seq       = open_seq_q;
  assign seg_open_first     = open_first_q;
  assign seg_open_index     = open_index_q;
  assign seg_open_ws        = open_ws_q;
  assign seg_open_wt        = open_wt_q;

  assign seg_close_valid    = close_valid_q;
  assign seg_close_seq      = close_seq_q;
  assign seg_close_rounds   = close_rounds_q;
  assign seg_close_last     = close_last_q;
  assign seg_close_protocol = close_protocol_q;

endmodule
