// ============================================================================
// cq_syn_ingest.v : syndrome rounds to ordered defect writes
// ============================================================================

module cq_syn_ingest #(
    parameter integer D           = 17,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // syndrome rounds
    input  wire                               s_syn_tvalid,
    output wire                               s_syn_tready,
    input  wire [        (D * D - 1) / 2-1:0] s_syn_tdata,
    input  wire                               s_syn_tuser,
    input  wire                               s_syn_tlast,
    // configuration
    input  wire                               enable,
    input  wire [                        2:0] weight_s,
    input  wire [                        2:0] weight_t,
    input  wire [             RING_SLOTS-1:0] slot_free,
    // defect store
    output wire                               store_open_valid,
    output wire [     $clog2(RING_SLOTS)-1:0] store_open_slot,
    output wire                               store_wr_valid,
    output wire [     $clog2(RING_SLOTS)-1:0] store_wr_slot,
    output wire [          $clog2(D + 1)-1:0] store_wr_round,
    output wire [$clog2((D * D - 1) / 2)-1:0] store_wr_stab,
    // segment events
    output wire                               seg_open_valid,
    output wire [                       15:0] seg_open_seq,
    output wire                               seg_open_first,
    output wire [                       15:0] seg_open_index,
    output wire [                        2:0] seg_open_ws,
    output wire [                        2:0] seg_open_wt,
    output wire                               seg_close_valid,
    output wire [                       15:0] seg_close_seq,
    output wire [          $clog2(D + 1)-1:0] seg_close_rounds,
    output wire                               seg_close_last,
    output wire                               seg_close_protocol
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
  // Two-round skid buffer
  // ==========================================================================
  // Ready is decoded from the occupancy register, so a stalled compressor
  // never reaches s_syn_tready in the same cycle.

  reg  [ENTRY_W-1:0] skid_entry_reg  [0:1];
  reg                skid_wr_ptr_reg;
  reg                skid_rd_ptr_reg;
  reg  [        1:0] skid_count_reg;
  reg  [        1:0] skid_count_next;

  wire               skid_push;
  wire               skid_pop;
  wire               skid_valid;
  wire [ENTRY_W-1:0] skid_head;

  assign s_syn_tready = rst_n & enable & ~skid_count_reg[1];
  assign skid_push    = s_syn_tvalid & s_syn_tready;
  assign skid_valid   = |skid_count_reg;
  assign skid_head    = skid_entry_reg[skid_rd_ptr_reg];

  always @(*) begin
    case ({
      skid_push, skid_pop
    })
      2'b10:   skid_count_next = skid_count_reg + 2'd1;
      2'b01:   skid_count_next = skid_count_reg - 2'd1;
      default: skid_count_next = skid_count_reg;
    endcase
  end

  always @(posedge clk) begin
    if (skid_push) begin
      skid_entry_reg[skid_wr_ptr_reg] <= {
        weight_t, weight_s, s_syn_tlast, s_syn_tuser, s_syn_tdata
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_wr_ptr_reg <= 1'b0;
      skid_rd_ptr_reg <= 1'b0;
      skid_count_reg  <= 2'd0;
    end else begin
      if (skid_push) skid_wr_ptr_reg <= ~skid_wr_ptr_reg;
      if (skid_pop) skid_rd_ptr_reg <= ~skid_rd_ptr_reg;
      skid_count_reg <= skid_count_next;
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
  reg  [  SROUND_W-1:0] load_round_reg;
  reg  [  SEGIDX_W-1:0] load_index_reg;
  reg  [     SEQ_W-1:0] load_seq_reg;
  reg                   exp_start_reg;
  reg  [ NUM_STABS-1:0] prev_round_reg;

  // weights of the running experiment
  reg  [  WEIGHT_W-1:0] exp_ws_reg;
  reg  [  WEIGHT_W-1:0] exp_wt_reg;

  // round in the compressor
  reg  [     PAD_W-1:0] pending_reg;
  reg  [NUM_CHUNKS-1:0] chunk_live_reg;
  reg                   close_pending_reg;
  reg  [  SROUND_W-1:0] cur_round_reg;
  reg  [     SEQ_W-1:0] cur_seq_reg;
  reg                   cur_last_reg;
  reg                   cur_protocol_reg;

  wire                  compress_idle;
  wire                  close_now;
  wire                  seg_start;
  wire                  seg_end;
  wire                  slot_ok;
  wire                  round_load;

  assign compress_idle = ~|chunk_live_reg;
  assign close_now     = compress_idle & close_pending_reg;
  assign seg_start     = (load_round_reg == {SROUND_W{1'b0}});
  assign seg_end       = head_final | (load_round_reg == LAST_ROUND);
  assign slot_ok       = slot_free[load_seq_reg[SLOT_W-1:0]];

  // A closing round holds off the next load for one cycle so that the close
  // and the following open never share a cycle.
  assign round_load    = skid_valid & compress_idle & ~close_pending_reg & (~seg_start | slot_ok);
  assign skid_pop      = round_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_round_reg    <= {SROUND_W{1'b0}};
      load_index_reg    <= {SEGIDX_W{1'b0}};
      load_seq_reg      <= {SEQ_W{1'b0}};
      exp_start_reg     <= 1'b1;
      prev_round_reg    <= {NUM_STABS{1'b0}};
      exp_ws_reg        <= {WEIGHT_W{1'b0}};
      exp_wt_reg        <= {WEIGHT_W{1'b0}};
      close_pending_reg <= 1'b0;
      cur_round_reg     <= {SROUND_W{1'b0}};
      cur_seq_reg       <= {SEQ_W{1'b0}};
      cur_last_reg      <= 1'b0;
      cur_protocol_reg  <= 1'b0;
    end else if (round_load) begin
      cur_round_reg     <= load_round_reg;
      cur_last_reg      <= head_final;
      cur_protocol_reg  <= head_user ^ head_last;
      close_pending_reg <= seg_end;

      if (seg_start) begin
        cur_seq_reg  <= load_seq_reg;
        load_seq_reg <= load_seq_reg + 1'b1;
      end

      if (exp_start_reg) begin
        exp_ws_reg <= head_ws;
        exp_wt_reg <= head_wt;
      end

      if (head_final) begin
        load_round_reg <= {SROUND_W{1'b0}};
        load_index_reg <= {SEGIDX_W{1'b0}};
        exp_start_reg  <= 1'b1;
        prev_round_reg <= {NUM_STABS{1'b0}};
      end else begin
        exp_start_reg  <= 1'b0;
        prev_round_reg <= head_data;
        if (load_round_reg == LAST_ROUND) begin
          load_round_reg <= {SROUND_W{1'b0}};
          load_index_reg <= load_index_reg + 1'b1;
        end else begin
          load_round_reg <= load_round_reg + 1'b1;
        end
      end
    end else if (close_now) begin
      close_pending_reg <= 1'b0;
    end
  end

  // ==========================================================================
  // Detectors
  // ==========================================================================

  wire [     PAD_W-1:0] detectors;
  wire [NUM_CHUNKS-1:0] detector_chunks;

  generate
    if (PAD_W > NUM_STABS) begin : g_pad
      assign detectors = {{(PAD_W - NUM_STABS) {1'b0}}, head_data ^ prev_round_reg};
    end else begin : g_nopad
      assign detectors = head_data ^ prev_round_reg;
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
  reg     [     PAD_W-1:0] pending_next;
  wire    [NUM_CHUNKS-1:0] chunk_live_next;

  integer                  bits_chunk;
  integer                  stab_chunk;
  integer                  stab_bit;
  integer                  pending_chunk;
  /* verilator lint_off UNUSEDSIGNAL */
  integer                  code;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chunk_pick  = chunk_live_reg & (~chunk_live_reg + 1'b1);
  assign bit_pick    = chunk_bits & (~chunk_bits + 1'b1);
  assign chunk_rest  = chunk_bits & ~bit_pick;
  assign chunk_clear = ~|chunk_rest;

  always @(*) begin
    chunk_bits = {CHUNK_W{1'b0}};
    for (bits_chunk = 0; bits_chunk < NUM_CHUNKS; bits_chunk = bits_chunk + 1) begin
      chunk_bits = chunk_bits |
          (pending_reg[bits_chunk*CHUNK_W+:CHUNK_W] & {CHUNK_W{chunk_pick[bits_chunk]}});
    end
  end

  // stabilizer code {chunk, bit}
  always @(*) begin
    pick_stab = {STAB_W{1'b0}};
    for (stab_chunk = 0; stab_chunk < NUM_CHUNKS; stab_chunk = stab_chunk + 1) begin
      code = stab_chunk * CHUNK_W;
      if (chunk_pick[stab_chunk]) pick_stab = pick_stab | code[STAB_W-1:0];
    end
    for (stab_bit = 0; stab_bit < CHUNK_W; stab_bit = stab_bit + 1) begin
      code = stab_bit;
      if (bit_pick[stab_bit]) pick_stab = pick_stab | code[STAB_W-1:0];
    end
  end

  // pending bits
  always @(*) begin
    pending_next = pending_reg;
    for (pending_chunk = 0; pending_chunk < NUM_CHUNKS; pending_chunk = pending_chunk + 1) begin
      if (chunk_pick[pending_chunk]) pending_next[pending_chunk*CHUNK_W+:CHUNK_W] = chunk_rest;
    end
  end

  always @(posedge clk) begin
    if (round_load) begin
      pending_reg <= detectors;
    end else begin
      pending_reg <= pending_next;
    end
  end

  // live chunks
  assign chunk_live_next = chunk_live_reg & ~(chunk_pick &{NUM_CHUNKS{chunk_clear}});

  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_live_reg <= {NUM_CHUNKS{1'b0}};
    end else if (round_load) begin
      chunk_live_reg <= detector_chunks;
    end else begin
      chunk_live_reg <= chunk_live_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  reg                wr_valid_reg;
  reg [  SLOT_W-1:0] wr_slot_reg;
  reg [SROUND_W-1:0] wr_round_reg;
  reg [  STAB_W-1:0] wr_stab_reg;

  reg                open_valid_reg;
  reg [   SEQ_W-1:0] open_seq_reg;
  reg                open_first_reg;
  reg [SEGIDX_W-1:0] open_index_reg;
  reg [WEIGHT_W-1:0] open_ws_reg;
  reg [WEIGHT_W-1:0] open_wt_reg;

  reg                close_valid_reg;
  reg [   SEQ_W-1:0] close_seq_reg;
  reg [SROUND_W-1:0] close_rounds_reg;
  reg                close_last_reg;
  reg                close_protocol_reg;

  // valids
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg    <= 1'b0;
      open_valid_reg  <= 1'b0;
      close_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg    <= ~compress_idle;
      open_valid_reg  <= round_load & seg_start;
      close_valid_reg <= close_now;
    end
  end

  // store write
  always @(posedge clk) begin
    if (!compress_idle) begin
      wr_slot_reg  <= cur_seq_reg[SLOT_W-1:0];
      wr_round_reg <= cur_round_reg;
      wr_stab_reg  <= pick_stab;
    end
  end

  // segment open
  always @(posedge clk) begin
    if (round_load & seg_start) begin
      open_seq_reg   <= load_seq_reg;
      open_first_reg <= exp_start_reg;
      open_index_reg <= load_index_reg;
      open_ws_reg    <= exp_start_reg ? head_ws : exp_ws_reg;
      open_wt_reg    <= exp_start_reg ? head_wt : exp_wt_reg;
    end
  end

  // segment close
  always @(posedge clk) begin
    if (close_now) begin
      close_seq_reg      <= cur_seq_reg;
      close_rounds_reg   <= cur_round_reg + 1'b1;
      close_last_reg     <= cur_last_reg;
      close_protocol_reg <= cur_protocol_reg;
    end
  end

  assign store_open_valid   = open_valid_reg;
  assign store_open_slot    = open_seq_reg[SLOT_W-1:0];
  assign store_wr_valid     = wr_valid_reg;
  assign store_wr_slot      = wr_slot_reg;
  assign store_wr_round     = wr_round_reg;
  assign store_wr_stab      = wr_stab_reg;

  assign seg_open_valid     = open_valid_reg;
  assign seg_open_seq       = open_seq_reg;
  assign seg_open_first     = open_first_reg;
  assign seg_open_index     = open_index_reg;
  assign seg_open_ws        = open_ws_reg;
  assign seg_open_wt        = open_wt_reg;

  assign seg_close_valid    = close_valid_reg;
  assign seg_close_seq      = close_seq_reg;
  assign seg_close_rounds   = close_rounds_reg;
  assign seg_close_last     = close_last_reg;
  assign seg_close_protocol = close_protocol_reg;

endmodule
