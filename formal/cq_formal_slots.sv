// ============================================================================
// cq_formal_slots.sv : slot release rules from any ring state
// ============================================================================

// The slot table starts in any state that meets the ring invariants below,
// with the segments from commit_seq - 1 up to open_seq - 1 in the ring, and
// the proof shows by induction that admissions, closes and in-order commits
// keep them. The release of every slot then follows the specification. With
// FROM_RESET set, the table is reset in the first cycle instead and the
// ring starts empty, so the same induction holds from reset. The obs_*
// inputs are tied to registers inside the slot table by the script.
module cq_formal_slots #(
    parameter integer D           = 3,
    parameter integer MAX_DEFECTS = 8,
    parameter integer RING_SLOTS  = 4,
    parameter integer FROM_RESET  = 0
) (
    clk,
    seg_open_valid,
    seg_open_index,
    seg_open_ws,
    seg_open_wt,
    seg_close_valid,
    seg_close_rounds,
    seg_close_last,
    seg_close_protocol,
    lower_done_valid,
    lower_done_slot,
    upper_done_valid,
    upper_done_slot,
    done_invalid,
    commit_valid,
    pick_enable,
    window_held,
    obs_committed
);

  `include "cq_defs.vh"

  // verilog_format: off
  input                   clk;
  input                   seg_open_valid;
  input  [SEGIDX_W-1:0]   seg_open_index;
  input  [WEIGHT_W-1:0]   seg_open_ws;
  input  [WEIGHT_W-1:0]   seg_open_wt;
  input                   seg_close_valid;
  input  [SROUND_W-1:0]   seg_close_rounds;
  input                   seg_close_last;
  input                   seg_close_protocol;
  input                   lower_done_valid;
  input  [SLOT_W-1:0]     lower_done_slot;
  input                   upper_done_valid;
  input  [SLOT_W-1:0]     upper_done_slot;
  input                   done_invalid;
  input                   commit_valid;
  input                   pick_enable;
  input                   window_held;
  input  [RING_SLOTS-1:0] obs_committed;
  // verilog_format: on

  // ==========================================================================
  // Neighbour state kept by the harness
  // ==========================================================================

  // Free at the start, so the ring may stand anywhere in sequence space
  reg                   first = 1'b1;
  reg  [     SEQ_W-1:0] open_seq;
  reg  [     SEQ_W-1:0] commit_seq;
  reg                   active;
  reg                   next_first;
  reg                   next_seam;
  reg  [RING_SLOTS-1:0] spec_seam;
  reg  [RING_SLOTS-1:0] spec_first;
  reg  [RING_SLOTS-1:0] spec_last;

  wire [     SEQ_W-1:0] newest = open_seq - 1'b1;
  wire [     SEQ_W-1:0] pending = open_seq - commit_seq;
  wire [    SLOT_W-1:0] open_slot = open_seq[SLOT_W-1:0];
  wire [    SLOT_W-1:0] newest_slot = newest[SLOT_W-1:0];
  wire [    SLOT_W-1:0] commit_slot = commit_seq[SLOT_W-1:0];
  wire [    SLOT_W-1:0] commit_prev = commit_slot - 1'b1;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  wire                             pick;
  wire [               SLOT_W-1:0] pick_slot;
  wire [           RING_SLOTS-1:0] slot_free;
  wire [           RING_SLOTS-1:0] slot_alloc;
  wire [           RING_SLOTS-1:0] slot_seam;
  wire [           RING_SLOTS-1:0] slot_first;
  wire [           RING_SLOTS-1:0] slot_last;
  wire [           RING_SLOTS-1:0] slot_protocol;
  wire [           RING_SLOTS-1:0] slot_lower_done;
  wire [           RING_SLOTS-1:0] slot_lower_invalid;
  wire [           RING_SLOTS-1:0] slot_upper_done;
  wire [           RING_SLOTS-1:0] slot_upper_invalid;
  wire [     RING_SLOTS*SEQ_W-1:0] slot_seq;
  wire [  RING_SLOTS*SEGIDX_W-1:0] slot_index;
  wire [  RING_SLOTS*SROUND_W-1:0] slot_rounds;
  wire [  RING_SLOTS*WEIGHT_W-1:0] slot_ws;
  wire [  RING_SLOTS*WEIGHT_W-1:0] slot_wt;
  wire [                      3:0] windows_waiting;
  wire [                 SLOT_W:0] ring_occupancy;

  // Without FROM_RESET the reset stays high, so every register of the
  // table starts free.
  wire table_rst_n = (FROM_RESET == 0) || !first;

  cq_dispatch_slots #(
      .D          (D),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) dut (
      .clk               (clk),
      .rst_n             (table_rst_n),
      .seg_open_valid    (seg_open_valid),
      .seg_open_seq      (open_seq),
      .seg_open_first    (next_first),
      .seg_open_index    (seg_open_index),
      .seg_open_ws       (seg_open_ws),
      .seg_open_wt       (seg_open_wt),
      .seg_close_valid   (seg_close_valid),
      .seg_close_seq     (newest),
      .seg_close_rounds  (seg_close_rounds),
      .seg_close_last    (seg_close_last),
      .seg_close_protocol(seg_close_protocol),
      .lower_done_valid  (lower_done_valid),
      .lower_done_slot   (lower_done_slot),
      .upper_done_valid  (upper_done_valid),
      .upper_done_slot   (upper_done_slot),
      .done_invalid      (done_invalid),
      .commit_valid      (commit_valid),
      .commit_seq        (commit_seq),
      .pick_enable       (pick_enable),
      .window_held       (window_held),
      .pick              (pick),
      .pick_slot         (pick_slot),
      .slot_free         (slot_free),
      .slot_alloc        (slot_alloc),
      .slot_seam         (slot_seam),
      .slot_first        (slot_first),
      .slot_last         (slot_last),
      .slot_protocol     (slot_protocol),
      .slot_lower_done   (slot_lower_done),
      .slot_lower_invalid(slot_lower_invalid),
      .slot_upper_done   (slot_upper_done),
      .slot_upper_invalid(slot_upper_invalid),
      .slot_seq          (slot_seq),
      .slot_index        (slot_index),
      .slot_rounds       (slot_rounds),
      .slot_ws           (slot_ws),
      .slot_wt           (slot_wt),
      .windows_waiting   (windows_waiting),
      .ring_occupancy    (ring_occupancy)
  );

  // ==========================================================================
  // Release rules of the specification
  // ==========================================================================

  // A slot holds the newest sequence number of its residue. It is taken
  // while that segment waits for its commit, and a committed seam stays
  // until the next core commits, unless it ends its experiment.
  reg [RING_SLOTS-1:0] spec_alloc;
  reg [RING_SLOTS-1:0] held_seam;
  reg                  ring_ok;

  always @(*) begin : b_rules
    integer slot;
    reg [SLOT_W-1:0] back;
    reg [SEQ_W-1:0] seq;
    reg [SLOT_W-1:0] below;
    reg [SLOT_W-1:0] above;

    ring_ok = (pending <= RING_SLOTS);
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin
      back = newest_slot - slot;
      seq = newest - back;
      below = slot - 1;
      above = slot + 1;
      held_seam[slot] = (back == pending) && spec_seam[slot] && !spec_last[slot];
      spec_alloc[slot] = (back < pending) || held_seam[slot];

      // the table agrees with the specification on every segment held
      if (spec_alloc[slot]) begin
        if (slot_seq[slot*SEQ_W+:SEQ_W] != seq) ring_ok = 1'b0;
        if (slot_seam[slot] != spec_seam[slot]) ring_ok = 1'b0;
        if (slot_first[slot] != spec_first[slot]) ring_ok = 1'b0;
        if (slot_last[slot] != spec_last[slot]) ring_ok = 1'b0;
        if (obs_committed[slot] != (back >= pending)) ring_ok = 1'b0;
        if (spec_first[slot] && spec_seam[slot]) ring_ok = 1'b0;
        if (spec_last[slot] && active && back == 0) ring_ok = 1'b0;
      end

      // a committed seam takes the place of one segment, and the core
      // above it belongs to the same experiment
      if (held_seam[slot] && pending == RING_SLOTS) ring_ok = 1'b0;
      if (held_seam[slot] && pending != 0 && (spec_first[above] || spec_seam[above]))
        ring_ok = 1'b0;
      if (held_seam[slot] && pending == 0 && (next_first || next_seam)) ring_ok = 1'b0;

      // Consecutive segments: a segment is the first of its experiment
      // when the one before was the last, and otherwise alternates
      // between core and seam.
      if (back != RING_SLOTS - 1) begin
        if (spec_first[slot] != spec_last[below]) ring_ok = 1'b0;
        if (spec_seam[slot] != (!spec_last[below] && !spec_seam[below])) ring_ok = 1'b0;
      end

      // a waiting core of a running experiment has its seam below it
      if (back < pending && !spec_seam[slot] && !spec_first[slot]) begin
        if (back == RING_SLOTS - 1) ring_ok = 1'b0;
        if (!spec_alloc[below] || !spec_seam[below] || spec_last[below]) ring_ok = 1'b0;
      end
    end

    // the segment to come follows the newest one
    if (active && pending == 0) ring_ok = 1'b0;
    if (!active && next_first != spec_last[newest_slot]) ring_ok = 1'b0;
    if (!active && next_seam != (!spec_last[newest_slot] && !spec_seam[newest_slot]))
      ring_ok = 1'b0;
    if (!active && !next_first && !next_seam && !held_seam[newest_slot] &&
        !(pending != 0 && spec_seam[newest_slot] && !spec_last[newest_slot]))
      ring_ok = 1'b0;
  end

  // ==========================================================================
  // Neighbours
  // ==========================================================================

  always @(*) begin
    if (first) begin
      assume (ring_ok);
      if (FROM_RESET == 0) begin
        assume (slot_alloc == spec_alloc);
      end else begin
        // an empty ring after the end of an experiment, with no event in
        // the reset cycle
        assume (open_seq == {SEQ_W{1'b0}} && commit_seq == {SEQ_W{1'b0}});
        assume (!active && next_first && !next_seam);
        assume (!seg_open_valid && !seg_close_valid && !commit_valid);
      end
    end

    // Ingest opens a segment when its slot is free and the last one is
    // closed, and closes the open one.
    if (seg_open_valid) begin
      assume (!active && !seg_close_valid);
      assume (slot_free[open_slot]);
      assume (seg_open_index[0] == next_seam);
    end
    if (seg_close_valid) assume (active);

    // the frame output commits in order, a closed segment that waits
    if (commit_valid) assume (pending != 0 && !(active && pending == 1));
  end

  always @(posedge clk) begin
    first <= 1'b0;
    if (seg_open_valid) begin
      open_seq              <= open_seq + 1'b1;
      active                <= 1'b1;
      spec_seam[open_slot]  <= next_seam;
      spec_first[open_slot] <= next_first;
      spec_last[open_slot]  <= 1'b0;
    end
    if (seg_close_valid) begin
      active                  <= 1'b0;
      spec_last[newest_slot]  <= seg_close_last;
      next_first              <= seg_close_last;
      next_seam               <= !seg_close_last && !spec_seam[newest_slot];
    end
    if (commit_valid) commit_seq <= commit_seq + 1'b1;
  end

  // ==========================================================================
  // Slot rules
  // ==========================================================================

  always @(*) begin
    if (!first) begin
      assert (ring_ok);
      // admitted once, released only by the commit rules
      assert (slot_alloc == spec_alloc);
      assert (slot_free == ~spec_alloc);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(*) begin
    if (!first) begin
      // a seam released at the next core's commit
      cover (commit_valid && !slot_seam[commit_slot] && !slot_first[commit_slot]
          && slot_alloc[commit_prev]);
      // a last seam released at its own commit
      cover (commit_valid && slot_seam[commit_slot] && slot_last[commit_slot]);
      // a seam kept after its own commit
      cover (commit_valid && slot_seam[commit_slot] && !slot_last[commit_slot]);
      // a core released at its commit, and a slot taken
      cover (commit_valid && !slot_seam[commit_slot] && slot_first[commit_slot]);
      cover (seg_open_valid && pending == RING_SLOTS - 1);
    end
  end

endmodule
