// ============================================================================
// cq_dispatcher.v : segment slot table and window dispatch
// ============================================================================
module cq_dispatcher #(
    parameter integer D           = 17,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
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
    seg_close_protocol,
    slot_free,
    store_rd_valid,
    store_rd_slot,
    store_rd_addr,
    store_rd_data_valid,
    store_rd_round,
    store_rd_stab,
    bank_count,
    bank_overflow,
    desc_valid,
    desc_ready,
    desc_type,
    desc_seq,
    desc_index,
    desc_rounds,
    desc_open_below,
    desc_open_above,
    desc_core_first,
    desc_core_last,
    desc_ws,
    desc_wt,
    desc_last,
    desc_reason,
    def_valid,
    def_ready,
    def_round,
    def_stab,
    def_end,
    art_valid,
    art_ready,
    art_seq,
    art_invalid,
    art_below,
    art_above,
    commit_valid,
    commit_seq,
    windows_waiting,
    ring_occupancy
);

  // verilator lint_off UNUSEDPARAM
  `include "cq_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // --------------------------------------------------------------------------
  // Local sizes and codes
  // --------------------------------------------------------------------------
  localparam integer NUM_BANKS = 3;
  localparam integer WAITING_W = 4;
  localparam integer WAITING_MAX = 15;
  localparam integer COUNT_W = $clog2(RING_SLOTS + 2);
  localparam integer SUM_W = (COUNT_W > WAITING_W) ? COUNT_W : WAITING_W + 1;

  localparam [SUM_W-1:0] WAITING_LIMIT = WAITING_MAX[SUM_W-1:0];

  localparam [WROUND_W-1:0] SEG_ROUNDS_WIDE = D[WROUND_W-1:0];

  localparam [1:0] DISPATCH_IDLE = 2'd0;
  localparam [1:0] DISPATCH_BUILD = 2'd1;
  localparam [1:0] DISPATCH_OFFER = 2'd2;
  localparam [1:0] DISPATCH_LOAD = 2'd3;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input clk;
  input rst_n;

  input seg_open_valid;
  input [SEQ_W-1:0] seg_open_seq;
  input seg_open_first;
  input [SEGIDX_W-1:0] seg_open_index;
  input [WEIGHT_W-1:0] seg_open_ws;
  input [WEIGHT_W-1:0] seg_open_wt;
  input seg_close_valid;
  // Only the slot bits of the closing sequence number are needed.
  // verilator lint_off UNUSEDSIGNAL
  input [SEQ_W-1:0] seg_close_seq;
  // verilator lint_on UNUSEDSIGNAL
  input [SROUND_W-1:0] seg_close_rounds;
  input seg_close_last;
  input seg_close_protocol;
  output [RING_SLOTS-1:0] slot_free;

  output store_rd_valid;
  output [SLOT_W-1:0] store_rd_slot;
  output [DEFECT_W-1:0] store_rd_addr;
  input store_rd_data_valid;
  input [SROUND_W-1:0] store_rd_round;
  input [STAB_W-1:0] store_rd_stab;
  input [RING_SLOTS*DCOUNT_W-1:0] bank_count;
  input [RING_SLOTS-1:0] bank_overflow;

  output [NUM_ENGINES-1:0] desc_valid;
  input [NUM_ENGINES-1:0] desc_ready;
  output desc_type;
  output [SEQ_W-1:0] desc_seq;
  output [SEGIDX_W-1:0] desc_index;
  output [WROUND_W-1:0] desc_rounds;
  output desc_open_below;
  output desc_open_above;
  output [WROUND_W-1:0] desc_core_first;
  output [WROUND_W-1:0] desc_core_last;
  output [WEIGHT_W-1:0] desc_ws;
  output [WEIGHT_W-1:0] desc_wt;
  output desc_last;
  output [REASON_W-1:0] desc_reason;

  output [NUM_ENGINES-1:0] def_valid;
  input [NUM_ENGINES-1:0] def_ready;
  output [WROUND_W-1:0] def_round;
  output [STAB_W-1:0] def_stab;
  output def_end;

  input [NUM_ENGINES-1:0] art_valid;
  output [NUM_ENGINES-1:0] art_ready;
  input [NUM_ENGINES*SEQ_W-1:0] art_seq;
  input [NUM_ENGINES-1:0] art_invalid;
  input [NUM_ENGINES*NUM_STABS-1:0] art_below;
  input [NUM_ENGINES*NUM_STABS-1:0] art_above;

  input commit_valid;
  input [SEQ_W-1:0] commit_seq;

  output [WAITING_W-1:0] windows_waiting;
  output [SLOT_W:0] ring_occupancy;

  // --------------------------------------------------------------------------
  // Slot table
  // --------------------------------------------------------------------------
  reg  [        RING_SLOTS-1:0] slot_alloc;
  reg  [        RING_SLOTS-1:0] slot_first;
  reg  [        RING_SLOTS-1:0] slot_last;
  reg  [        RING_SLOTS-1:0] slot_closed;
  reg  [        RING_SLOTS-1:0] slot_protocol;
  reg  [        RING_SLOTS-1:0] slot_dispatched;
  reg  [        RING_SLOTS-1:0] slot_committed;
  reg  [        RING_SLOTS-1:0] slot_lower_done;
  reg  [        RING_SLOTS-1:0] slot_lower_invalid;
  reg  [        RING_SLOTS-1:0] slot_upper_done;
  reg  [        RING_SLOTS-1:0] slot_upper_invalid;
  reg  [             SEQ_W-1:0] slot_seq           [0:RING_SLOTS-1];
  reg  [          SEGIDX_W-1:0] slot_index         [0:RING_SLOTS-1];
  reg  [          SROUND_W-1:0] slot_rounds        [0:RING_SLOTS-1];
  reg  [          WEIGHT_W-1:0] slot_ws            [0:RING_SLOTS-1];
  reg  [          WEIGHT_W-1:0] slot_wt            [0:RING_SLOTS-1];
  wire [        RING_SLOTS-1:0] slot_seam;

  // --------------------------------------------------------------------------
  // Dispatch state
  // --------------------------------------------------------------------------
  reg  [                   1:0] dispatch_state;
  reg  [        RING_SLOTS-1:0] ready_q;
  reg  [            SLOT_W-1:0] head_slot;
  reg  [            SLOT_W-1:0] chosen_slot;
  reg  [       NUM_ENGINES-1:0] offer_engine;
  reg  [       NUM_ENGINES-1:0] art_grant;
  reg  [         WAITING_W-1:0] waiting_q;
  reg  [              SLOT_W:0] occupancy_q;

  // Descriptor and load plan, held from build to the end of the load
  reg                           desc_type_q;
  reg  [             SEQ_W-1:0] desc_seq_q;
  reg  [          SEGIDX_W-1:0] desc_index_q;
  reg  [          WROUND_W-1:0] desc_rounds_q;
  reg                           desc_open_below_q;
  reg                           desc_open_above_q;
  reg  [          WROUND_W-1:0] desc_core_first_q;
  reg  [          WROUND_W-1:0] desc_core_last_q;
  reg  [          WEIGHT_W-1:0] desc_ws_q;
  reg  [          WEIGHT_W-1:0] desc_wt_q;
  reg                           desc_last_q;
  reg  [          REASON_W-1:0] desc_reason_q;
  reg  [         NUM_BANKS-1:0] plan_bank_used;
  reg  [  NUM_BANKS*SLOT_W-1:0] plan_bank_slot;
  reg  [NUM_BANKS*WROUND_W-1:0] plan_bank_offset;
  reg  [          SROUND_W-1:0] plan_last_round;
  reg                           plan_first_written;
  reg                           plan_last_written;

  genvar slot;

  // --------------------------------------------------------------------------
  // Window readiness
  // --------------------------------------------------------------------------
  // The slot after a core holds its seam only when the sequence number one
  // above is there. Live segments span fewer than 2*RING_SLOTS numbers, so
  // the bit just above the slot number tells the two candidates apart.
  wire [RING_SLOTS-1:0] next_present;
  wire [RING_SLOTS-1:0] core_ready;
  wire [RING_SLOTS-1:0] seam_ready;
  wire [RING_SLOTS-1:0] ready;

  generate
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : gen_ready
      localparam integer NEXT = (slot + 1) % RING_SLOTS;
      localparam [0:0] WRAP = (slot == RING_SLOTS - 1) ? 1'b1 : 1'b0;

      assign slot_seam[slot] = slot_index[slot][0];
      assign next_present[slot] = slot_alloc[NEXT] &&
          (slot_seq[NEXT][SLOT_W] == (slot_seq[slot][SLOT_W] ^ WRAP));
      assign core_ready[slot] = slot_alloc[slot] && !slot_seam[slot] && slot_closed[slot] &&
          !slot_dispatched[slot] &&
          (slot_last[slot] || (next_present[slot] && slot_closed[NEXT]));
      assign seam_ready[slot] = slot_alloc[slot] && slot_seam[slot] && slot_closed[slot] &&
          !slot_dispatched[slot] && slot_lower_done[slot] &&
          (slot_upper_done[slot] || slot_last[slot]);
    end
  endgenerate

  assign ready = core_ready | seam_ready;

  // --------------------------------------------------------------------------
  // Oldest ready window
  // --------------------------------------------------------------------------
  reg [RING_SLOTS-1:0] ready_rotated;
  reg [    SLOT_W-1:0] pick_offset;

  always @* begin : rotate_ready
    integer offset;
    reg [SLOT_W-1:0] rotated_slot;
    for (offset = 0; offset < RING_SLOTS; offset = offset + 1) begin
      rotated_slot          = head_slot + offset[SLOT_W-1:0];
      ready_rotated[offset] = ready_q[rotated_slot];
    end
  end

  always @* begin : lowest_ready
    integer offset;
    pick_offset = {SLOT_W{1'b0}};
    for (offset = RING_SLOTS - 1; offset >= 0; offset = offset - 1) begin
      if (ready_rotated[offset]) pick_offset = offset[SLOT_W-1:0];
    end
  end

  wire                   pick = (dispatch_state == DISPATCH_IDLE) && |ready_q;
  wire [     SLOT_W-1:0] pick_slot = head_slot + pick_offset;

  // --------------------------------------------------------------------------
  // Artificial vector writes
  // --------------------------------------------------------------------------
  // One engine is granted per cycle from a registered grant, so the engine
  // outputs only pass through the target check on their way to the RAMs.
  reg  [      SEQ_W-1:0] art_sel_seq;
  reg                    art_sel_invalid;
  reg  [  NUM_STABS-1:0] art_sel_below;
  reg  [  NUM_STABS-1:0] art_sel_above;
  wire [NUM_ENGINES-1:0] art_take = art_valid & art_grant;
  wire                   art_write = |art_take;
  reg  [NUM_ENGINES-1:0] art_grant_next;

  always @* begin : art_select
    integer engine;
    art_sel_seq     = {SEQ_W{1'b0}};
    art_sel_invalid = 1'b0;
    art_sel_below   = {NUM_STABS{1'b0}};
    art_sel_above   = {NUM_STABS{1'b0}};
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
      if (art_grant[engine]) begin
        art_sel_seq     = art_sel_seq | art_seq[engine*SEQ_W+:SEQ_W];
        art_sel_invalid = art_sel_invalid | art_invalid[engine];
        art_sel_below   = art_sel_below | art_below[engine*NUM_STABS+:NUM_STABS];
        art_sel_above   = art_sel_above | art_above[engine*NUM_STABS+:NUM_STABS];
      end
    end
  end

  always @* begin : art_lowest
    integer engine;
    art_grant_next = {NUM_ENGINES{1'b0}};
    for (engine = NUM_ENGINES - 1; engine >= 0; engine = engine - 1) begin
      if (art_valid[engine] && !art_take[engine]) begin
        art_grant_next         = {NUM_ENGINES{1'b0}};
        art_grant_next[engine] = 1'b1;
      end
    end
  end

  assign art_ready = art_grant;

  // The seam above takes the above vector into its first round, and the seam
  // below takes the below vector into its last round. A target that is not a
  // seam of the same experiment holding the expected number is left alone.
  wire [SEQ_W-1:0] above_seq = art_sel_seq + 1'b1;
  wire [SEQ_W-1:0] below_seq = art_sel_seq - 1'b1;
  wire [SLOT_W-1:0] above_slot = above_seq[SLOT_W-1:0];
  wire [SLOT_W-1:0] below_slot = below_seq[SLOT_W-1:0];
  wire above_target = slot_alloc[above_slot] && slot_seam[above_slot] &&
      (slot_seq[above_slot] == above_seq);
  wire below_target = slot_alloc[below_slot] && slot_seam[below_slot] && !slot_last[below_slot] &&
      (slot_seq[below_slot] == below_seq);
  wire above_hit = art_write && above_target;
  wire below_hit = art_write && below_target;
  wire first_we = above_hit && !art_sel_invalid;
  wire last_we = below_hit && !art_sel_invalid;

  // --------------------------------------------------------------------------
  // Artificial vector store
  // --------------------------------------------------------------------------
  wire art_re = (dispatch_state == DISPATCH_BUILD);
  wire [NUM_STABS-1:0] first_rdata;
  wire [NUM_STABS-1:0] last_rdata;

  cq_ram_1r1w #(
      .WIDTH(NUM_STABS),
      .DEPTH(RING_SLOTS)
  ) first_vectors (
      .clk  (clk),
      .re   (art_re),
      .raddr(chosen_slot),
      .rdata(first_rdata),
      .we   (first_we),
      .waddr(above_slot),
      .wdata(art_sel_above)
  );

  cq_ram_1r1w #(
      .WIDTH(NUM_STABS),
      .DEPTH(RING_SLOTS)
  ) last_vectors (
      .clk  (clk),
      .re   (art_re),
      .raddr(chosen_slot),
      .rdata(last_rdata),
      .we   (last_we),
      .waddr(below_slot),
      .wdata(art_sel_below)
  );

  // --------------------------------------------------------------------------
  // Commit and release
  // --------------------------------------------------------------------------
  wire [SLOT_W-1:0] commit_slot = commit_seq[SLOT_W-1:0];
  wire [SLOT_W-1:0] commit_prev = commit_slot - 1'b1;
  wire commit_hit = commit_valid && slot_alloc[commit_slot] && (slot_seq[commit_slot] == commit_seq);
  wire commit_core = commit_hit && !slot_seam[commit_slot];
  wire release_own = commit_core || (commit_hit && slot_last[commit_slot]);
  wire release_prev = commit_core && !slot_first[commit_slot] && slot_committed[commit_prev];

  // --------------------------------------------------------------------------
  // Slot table update
  // --------------------------------------------------------------------------
  wire [SLOT_W-1:0] open_slot = seg_open_seq[SLOT_W-1:0];
  wire [SLOT_W-1:0] close_slot = seg_close_seq[SLOT_W-1:0];

  always @(posedge clk) begin : slot_update
    integer entry;
    if (!rst_n) begin
      slot_alloc         <= {RING_SLOTS{1'b0}};
      slot_first         <= {RING_SLOTS{1'b0}};
      slot_last          <= {RING_SLOTS{1'b0}};
      slot_closed        <= {RING_SLOTS{1'b0}};
      slot_protocol      <= {RING_SLOTS{1'b0}};
      slot_dispatched    <= {RING_SLOTS{1'b0}};
      slot_committed     <= {RING_SLOTS{1'b0}};
      slot_lower_done    <= {RING_SLOTS{1'b0}};
      slot_lower_invalid <= {RING_SLOTS{1'b0}};
      slot_upper_done    <= {RING_SLOTS{1'b0}};
      slot_upper_invalid <= {RING_SLOTS{1'b0}};
      for (entry = 0; entry < RING_SLOTS; entry = entry + 1) begin
        slot_seq[entry]    <= {SEQ_W{1'b0}};
        slot_index[entry]  <= {SEGIDX_W{1'b0}};
        slot_rounds[entry] <= {SROUND_W{1'b0}};
        slot_ws[entry]     <= {WEIGHT_W{1'b0}};
        slot_wt[entry]     <= {WEIGHT_W{1'b0}};
      end
    end else begin
      // admission
      if (seg_open_valid) begin
        slot_alloc[open_slot]         <= 1'b1;
        slot_first[open_slot]         <= seg_open_first;
        slot_last[open_slot]          <= 1'b0;
        slot_closed[open_slot]        <= 1'b0;
        slot_protocol[open_slot]      <= 1'b0;
        slot_dispatched[open_slot]    <= 1'b0;
        slot_committed[open_slot]     <= 1'b0;
        slot_lower_done[open_slot]    <= 1'b0;
        slot_lower_invalid[open_slot] <= 1'b0;
        slot_upper_done[open_slot]    <= 1'b0;
        slot_upper_invalid[open_slot] <= 1'b0;
        slot_seq[open_slot]           <= seg_open_seq;
        slot_index[open_slot]         <= seg_open_index;
        slot_rounds[open_slot]        <= {SROUND_W{1'b0}};
        slot_ws[open_slot]            <= seg_open_ws;
        slot_wt[open_slot]            <= seg_open_wt;
      end

      // segment complete
      if (seg_close_valid) begin
        slot_closed[close_slot]   <= 1'b1;
        slot_last[close_slot]     <= seg_close_last;
        slot_protocol[close_slot] <= seg_close_protocol;
        slot_rounds[close_slot]   <= seg_close_rounds;
      end

      // A window done
      if (above_hit) begin
        slot_lower_done[above_slot]    <= 1'b1;
        slot_lower_invalid[above_slot] <= art_sel_invalid;
      end
      if (below_hit) begin
        slot_upper_done[below_slot]    <= 1'b1;
        slot_upper_invalid[below_slot] <= art_sel_invalid;
      end

      // dispatch
      if (pick) slot_dispatched[pick_slot] <= 1'b1;

      // commit
      if (commit_hit) slot_committed[commit_slot] <= 1'b1;
      if (release_own) slot_alloc[commit_slot] <= 1'b0;
      if (release_prev) slot_alloc[commit_prev] <= 1'b0;
    end
  end

  assign slot_free = ~slot_alloc;

  // --------------------------------------------------------------------------
  // Descriptor build
  // --------------------------------------------------------------------------
  wire [SLOT_W-1:0] chosen_prev = chosen_slot - 1'b1;
  wire [SLOT_W-1:0] chosen_next = chosen_slot + 1'b1;
  wire chosen_seam = slot_seam[chosen_slot];
  wire has_below = !slot_first[chosen_slot];
  wire has_above = !slot_last[chosen_slot];
  wire above_last = slot_last[chosen_next];

  wire [WROUND_W-1:0] rounds_core = {{(WROUND_W - SROUND_W) {1'b0}}, slot_rounds[chosen_slot]};
  wire [WROUND_W-1:0] rounds_below = has_below ?
      {{(WROUND_W - SROUND_W) {1'b0}}, slot_rounds[chosen_prev]} : {WROUND_W{1'b0}};
  wire [WROUND_W-1:0] rounds_above = has_above ?
      {{(WROUND_W - SROUND_W) {1'b0}}, slot_rounds[chosen_next]} : {WROUND_W{1'b0}};
  wire [WROUND_W-1:0] seg_rounds = SEG_ROUNDS_WIDE;
  wire [WROUND_W-1:0] core_first = has_below ? seg_rounds : {WROUND_W{1'b0}};

  wire a_bank = (has_below && bank_overflow[chosen_prev]) || bank_overflow[chosen_slot] ||
      (has_above && bank_overflow[chosen_next]);
  wire a_protocol = (slot_last[chosen_slot] && slot_protocol[chosen_slot]) ||
      (has_above && above_last && slot_protocol[chosen_next]);
  wire b_neighbour = slot_lower_invalid[chosen_slot] || slot_upper_invalid[chosen_slot];

  reg [REASON_W-1:0] a_reason;
  reg [REASON_W-1:0] b_reason;

  always @* begin
    a_reason                   = {REASON_W{1'b0}};
    a_reason[REASON_BANK]      = a_bank;
    a_reason[REASON_PROTOCOL]  = a_protocol;
    b_reason                   = {REASON_W{1'b0}};
    b_reason[REASON_NEIGHBOUR] = b_neighbour;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_type_q        <= WIN_A;
      desc_seq_q         <= {SEQ_W{1'b0}};
      desc_index_q       <= {SEGIDX_W{1'b0}};
      desc_rounds_q      <= {WROUND_W{1'b0}};
      desc_open_below_q  <= 1'b0;
      desc_open_above_q  <= 1'b0;
      desc_core_first_q  <= {WROUND_W{1'b0}};
      desc_core_last_q   <= {WROUND_W{1'b0}};
      desc_ws_q          <= {WEIGHT_W{1'b0}};
      desc_wt_q          <= {WEIGHT_W{1'b0}};
      desc_last_q        <= 1'b0;
      desc_reason_q      <= {REASON_W{1'b0}};
      plan_bank_used     <= {NUM_BANKS{1'b0}};
      plan_bank_slot     <= {(NUM_BANKS * SLOT_W) {1'b0}};
      plan_bank_offset   <= {(NUM_BANKS * WROUND_W) {1'b0}};
      plan_last_round    <= {SROUND_W{1'b0}};
      plan_first_written <= 1'b0;
      plan_last_written  <= 1'b0;
    end else if (dispatch_state == DISPATCH_BUILD) begin
      desc_seq_q      <= slot_seq[chosen_slot];
      desc_index_q    <= slot_index[chosen_slot];
      desc_ws_q       <= slot_ws[chosen_slot];
      desc_wt_q       <= slot_wt[chosen_slot];
      desc_last_q     <= slot_last[chosen_slot];
      plan_last_round <= slot_rounds[chosen_slot] - 1'b1;
      if (!chosen_seam) begin
        desc_type_q        <= WIN_A;
        desc_rounds_q      <= rounds_below + rounds_core + rounds_above;
        desc_open_below_q  <= has_below;
        desc_open_above_q  <= has_above && !above_last;
        desc_core_first_q  <= core_first;
        desc_core_last_q   <= core_first + rounds_core - 1'b1;
        desc_reason_q      <= a_reason;
        plan_bank_used     <= {has_above, 1'b1, has_below};
        plan_bank_slot     <= {chosen_next, chosen_slot, chosen_prev};
        plan_bank_offset   <= {core_first + seg_rounds, core_first, {WROUND_W{1'b0}}};
        plan_first_written <= 1'b0;
        plan_last_written  <= 1'b0;
      end else begin
        desc_type_q        <= WIN_B;
        desc_rounds_q      <= rounds_core;
        desc_open_below_q  <= 1'b0;
        desc_open_above_q  <= 1'b0;
        desc_core_first_q  <= {WROUND_W{1'b0}};
        desc_core_last_q   <= rounds_core - 1'b1;
        desc_reason_q      <= b_reason;
        plan_bank_used     <= {{(NUM_BANKS - 1) {1'b0}}, 1'b1};
        plan_bank_slot     <= {chosen_slot, chosen_slot, chosen_slot};
        plan_bank_offset   <= {(NUM_BANKS * WROUND_W) {1'b0}};
        plan_first_written <= slot_lower_done[chosen_slot] && !slot_lower_invalid[chosen_slot];
        plan_last_written  <= slot_upper_done[chosen_slot] && !slot_upper_invalid[chosen_slot];
      end
    end
  end

  assign desc_valid      = offer_engine;
  assign desc_type       = desc_type_q;
  assign desc_seq        = desc_seq_q;
  assign desc_index      = desc_index_q;
  assign desc_rounds     = desc_rounds_q;
  assign desc_open_below = desc_open_below_q;
  assign desc_open_above = desc_open_above_q;
  assign desc_core_first = desc_core_first_q;
  assign desc_core_last  = desc_core_last_q;
  assign desc_ws         = desc_ws_q;
  assign desc_wt         = desc_wt_q;
  assign desc_last       = desc_last_q;
  assign desc_reason     = desc_reason_q;

  // --------------------------------------------------------------------------
  // Descriptor offer
  // --------------------------------------------------------------------------
  reg [NUM_ENGINES-1:0] idle_lowest;

  always @* begin : lowest_idle
    integer engine;
    idle_lowest = {NUM_ENGINES{1'b0}};
    for (engine = NUM_ENGINES - 1; engine >= 0; engine = engine - 1) begin
      if (desc_ready[engine]) begin
        idle_lowest         = {NUM_ENGINES{1'b0}};
        idle_lowest[engine] = 1'b1;
      end
    end
  end

  wire offer_taken = |(offer_engine & desc_ready);
  wire load_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch_state <= DISPATCH_IDLE;
      chosen_slot <= {SLOT_W{1'b0}};
      offer_engine <= {NUM_ENGINES{1'b0}};
    end else begin
      case (dispatch_state)
        DISPATCH_IDLE: begin
          if (pick) begin
            chosen_slot <= pick_slot;
            dispatch_state <= DISPATCH_BUILD;
          end
        end
        DISPATCH_BUILD: dispatch_state <= DISPATCH_OFFER;
        DISPATCH_OFFER: begin
          if (offer_taken) begin
            offer_engine   <= {NUM_ENGINES{1'b0}};
            dispatch_state <= DISPATCH_LOAD;
          end else if (offer_engine == {NUM_ENGINES{1'b0}}) begin
            offer_engine <= idle_lowest;
          end
        end
        default: begin
          if (load_done) dispatch_state <= DISPATCH_IDLE;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Defect stream
  // --------------------------------------------------------------------------
  cq_dispatch_loader #(
      .D          (D),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) loader (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (offer_taken),
      .start_engine       (offer_engine),
      .plan_type          (desc_type_q),
      .plan_skip          (|desc_reason_q),
      .plan_bank_used     (plan_bank_used),
      .plan_bank_slot     (plan_bank_slot),
      .plan_bank_offset   (plan_bank_offset),
      .plan_last_round    (plan_last_round),
      .plan_first_vector  (first_rdata & {NUM_STABS{plan_first_written}}),
      .plan_last_vector   (last_rdata & {NUM_STABS{plan_last_written}}),
      .done               (load_done),
      .store_rd_valid     (store_rd_valid),
      .store_rd_slot      (store_rd_slot),
      .store_rd_addr      (store_rd_addr),
      .store_rd_data_valid(store_rd_data_valid),
      .store_rd_round     (store_rd_round),
      .store_rd_stab      (store_rd_stab),
      .bank_count         (bank_count),
      .def_valid          (def_valid),
      .def_ready          (def_ready),
      .def_round          (def_round),
      .def_stab           (def_stab),
      .def_end            (def_end)
  );

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  reg [SUM_W-1:0] ready_count;
  reg [SUM_W-1:0] alloc_count;

  always @* begin : count_slots
    integer entry;
    ready_count = {SUM_W{1'b0}};
    alloc_count = {SUM_W{1'b0}};
    for (entry = 0; entry < RING_SLOTS; entry = entry + 1) begin
      ready_count = ready_count + {{(SUM_W - 1) {1'b0}}, ready[entry]};
      alloc_count = alloc_count + {{(SUM_W - 1) {1'b0}}, slot_alloc[entry]};
    end
    if ((dispatch_state == DISPATCH_BUILD) || (dispatch_state == DISPATCH_OFFER))
      ready_count = ready_count + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_q     <= {RING_SLOTS{1'b0}};
      head_slot   <= {SLOT_W{1'b0}};
      art_grant   <= {NUM_ENGINES{1'b0}};
      waiting_q   <= {WAITING_W{1'b0}};
      occupancy_q <= {(SLOT_W + 1) {1'b0}};
    end else begin
      ready_q     <= ready;
      art_grant   <= art_grant_next;
      occupancy_q <= alloc_count[SLOT_W:0];
      if (ready_count > WAITING_LIMIT) waiting_q <= WAITING_LIMIT[WAITING_W-1:0];
      else waiting_q <= ready_count[WAITING_W-1:0];
      if (commit_hit) head_slot <= commit_slot + 1'b1;
    end
  end

  assign windows_waiting = waiting_q;
  assign ring_occupancy  = occupancy_q;

endmodule
