// ============================================================================
// cq_dispatch_slots.v : slot table, window readiness and oldest pick
// ============================================================================

module cq_dispatch_slots #(
    parameter integer D           = 17,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input                                 clk,
    input                                 rst_n,
    // segment events
    input                                 seg_open_valid,
    input  [                        15:0] seg_open_seq,
    input                                 seg_open_first,
    input  [                        15:0] seg_open_index,
    input  [                         2:0] seg_open_ws,
    input  [                         2:0] seg_open_wt,
    input                                 seg_close_valid,
    // Only the slot bits of the closing sequence number are needed.
    // verilator lint_off UNUSEDSIGNAL
    input  [                        15:0] seg_close_seq,
    // verilator lint_on UNUSEDSIGNAL
    input  [           $clog2(D + 1)-1:0] seg_close_rounds,
    input                                 seg_close_last,
    input                                 seg_close_protocol,
    // A window done, from the artificial store
    input                                 lower_done_valid,
    input  [      $clog2(RING_SLOTS)-1:0] lower_done_slot,
    input                                 upper_done_valid,
    input  [      $clog2(RING_SLOTS)-1:0] upper_done_slot,
    input                                 done_invalid,
    // commit from the frame output
    input                                 commit_valid,
    input  [                        15:0] commit_seq,
    // dispatch sequence
    input                                 pick_enable,
    input                                 window_held,
    output                                pick,
    output [      $clog2(RING_SLOTS)-1:0] pick_slot,
    // slot fields
    output [              RING_SLOTS-1:0] slot_free,
    output [              RING_SLOTS-1:0] slot_alloc,
    output [              RING_SLOTS-1:0] slot_seam,
    output [              RING_SLOTS-1:0] slot_first,
    output [              RING_SLOTS-1:0] slot_last,
    output [              RING_SLOTS-1:0] slot_protocol,
    output [              RING_SLOTS-1:0] slot_lower_done,
    output [              RING_SLOTS-1:0] slot_lower_invalid,
    output [              RING_SLOTS-1:0] slot_upper_done,
    output [              RING_SLOTS-1:0] slot_upper_invalid,
    output [           RING_SLOTS*16-1:0] slot_seq,
    output [           RING_SLOTS*16-1:0] slot_index,
    output [RING_SLOTS*$clog2(D + 1)-1:0] slot_rounds,
    output [            RING_SLOTS*3-1:0] slot_ws,
    output [            RING_SLOTS*3-1:0] slot_wt,
    // status
    output [                         3:0] windows_waiting,
    output [        $clog2(RING_SLOTS):0] ring_occupancy
);

  // verilator lint_off UNUSEDPARAM
  `include "cq_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  localparam integer WAITING_W = 4;
  localparam integer WAITING_MAX = 15;
  localparam integer COUNT_W = $clog2(RING_SLOTS + 2);
  localparam integer SUM_W = (COUNT_W > WAITING_W) ? COUNT_W : WAITING_W + 1;

  localparam [SUM_W-1:0] WAITING_LIMIT = WAITING_MAX[SUM_W-1:0];

  // --------------------------------------------------------------------------
  // Slot table
  // --------------------------------------------------------------------------
  reg [RING_SLOTS-1:0] slot_alloc_reg;
  reg [RING_SLOTS-1:0] slot_first_reg;
  reg [RING_SLOTS-1:0] slot_last_reg;
  reg [RING_SLOTS-1:0] slot_closed_reg;
  reg [RING_SLOTS-1:0] slot_protocol_reg;
  reg [RING_SLOTS-1:0] slot_dispatched_reg;
  reg [RING_SLOTS-1:0] slot_committed_reg;
  reg [RING_SLOTS-1:0] slot_lower_done_reg;
  reg [RING_SLOTS-1:0] slot_lower_invalid_reg;
  reg [RING_SLOTS-1:0] slot_upper_done_reg;
  reg [RING_SLOTS-1:0] slot_upper_invalid_reg;
  reg [     SEQ_W-1:0] slot_seq_reg           [0:RING_SLOTS-1];
  reg [  SEGIDX_W-1:0] slot_index_reg         [0:RING_SLOTS-1];
  reg [  SROUND_W-1:0] slot_rounds_reg        [0:RING_SLOTS-1];
  reg [  WEIGHT_W-1:0] slot_ws_reg            [0:RING_SLOTS-1];
  reg [  WEIGHT_W-1:0] slot_wt_reg            [0:RING_SLOTS-1];

  reg [RING_SLOTS-1:0] ready_reg;
  reg [    SLOT_W-1:0] head_slot_reg;
  reg [ WAITING_W-1:0] waiting_reg;
  reg [      SLOT_W:0] occupancy_reg;

  genvar slot;

  generate
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : gen_fields
      assign slot_seam[slot] = slot_index_reg[slot][0];
      assign slot_seq[slot*SEQ_W+:SEQ_W] = slot_seq_reg[slot];
      assign slot_index[slot*SEGIDX_W+:SEGIDX_W] = slot_index_reg[slot];
      assign slot_rounds[slot*SROUND_W+:SROUND_W] = slot_rounds_reg[slot];
      assign slot_ws[slot*WEIGHT_W+:WEIGHT_W] = slot_ws_reg[slot];
      assign slot_wt[slot*WEIGHT_W+:WEIGHT_W] = slot_wt_reg[slot];
    end
  endgenerate

  assign slot_free          = ~slot_alloc_reg;
  assign slot_alloc         = slot_alloc_reg;
  assign slot_first         = slot_first_reg;
  assign slot_last          = slot_last_reg;
  assign slot_protocol      = slot_protocol_reg;
  assign slot_lower_done    = slot_lower_done_reg;
  assign slot_lower_invalid = slot_lower_invalid_reg;
  assign slot_upper_done    = slot_upper_done_reg;
  assign slot_upper_invalid = slot_upper_invalid_reg;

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

      assign next_present[slot] = slot_alloc_reg[NEXT] &&
          (slot_seq_reg[NEXT][SLOT_W] == (slot_seq_reg[slot][SLOT_W] ^ WRAP));
      assign core_ready[slot] = slot_alloc_reg[slot] && !slot_seam[slot] &&
          slot_closed_reg[slot] && !slot_dispatched_reg[slot] &&
          (slot_last_reg[slot] || (next_present[slot] && slot_closed_reg[NEXT]));
      assign seam_ready[slot] = slot_alloc_reg[slot] && slot_seam[slot] &&
          slot_closed_reg[slot] && !slot_dispatched_reg[slot] && slot_lower_done_reg[slot] &&
          (slot_upper_done_reg[slot] || slot_last_reg[slot]);
    end
  endgenerate

  assign ready = core_ready | seam_ready;

  // --------------------------------------------------------------------------
  // Oldest ready window
  // --------------------------------------------------------------------------
  reg [RING_SLOTS-1:0] ready_rotated;
  reg [    SLOT_W-1:0] pick_offset;

  always @* begin : rotate_ready
    integer rotate_index;
    reg [SLOT_W-1:0] rotated_slot;
    for (rotate_index = 0; rotate_index < RING_SLOTS; rotate_index = rotate_index + 1) begin
      rotated_slot                = head_slot_reg + rotate_index[SLOT_W-1:0];
      ready_rotated[rotate_index] = ready_reg[rotated_slot];
    end
  end

  always @* begin : lowest_ready
    integer pick_index;
    pick_offset = {SLOT_W{1'b0}};
    for (pick_index = RING_SLOTS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (ready_rotated[pick_index]) pick_offset = pick_index[SLOT_W-1:0];
    end
  end

  assign pick      = pick_enable && |ready_reg;
  assign pick_slot = head_slot_reg + pick_offset;

  // --------------------------------------------------------------------------
  // Commit and release
  // --------------------------------------------------------------------------
  wire [SLOT_W-1:0] commit_slot = commit_seq[SLOT_W-1:0];
  wire [SLOT_W-1:0] commit_prev = commit_slot - 1'b1;
  wire commit_hit = commit_valid && slot_alloc_reg[commit_slot] &&
      (slot_seq_reg[commit_slot] == commit_seq);
  wire commit_core = commit_hit && !slot_seam[commit_slot];
  wire release_own = commit_core || (commit_hit && slot_last_reg[commit_slot]);
  wire release_prev = commit_core && !slot_first_reg[commit_slot] &&
      slot_committed_reg[commit_prev];

  // --------------------------------------------------------------------------
  // Slot table update
  // --------------------------------------------------------------------------
  wire [SLOT_W-1:0] open_slot = seg_open_seq[SLOT_W-1:0];
  wire [SLOT_W-1:0] close_slot = seg_close_seq[SLOT_W-1:0];

  always @(posedge clk) begin : slot_update
    integer entry;
    if (!rst_n) begin
      slot_alloc_reg         <= {RING_SLOTS{1'b0}};
      slot_first_reg         <= {RING_SLOTS{1'b0}};
      slot_last_reg          <= {RING_SLOTS{1'b0}};
      slot_closed_reg        <= {RING_SLOTS{1'b0}};
      slot_protocol_reg      <= {RING_SLOTS{1'b0}};
      slot_dispatched_reg    <= {RING_SLOTS{1'b0}};
      slot_committed_reg     <= {RING_SLOTS{1'b0}};
      slot_lower_done_reg    <= {RING_SLOTS{1'b0}};
      slot_lower_invalid_reg <= {RING_SLOTS{1'b0}};
      slot_upper_done_reg    <= {RING_SLOTS{1'b0}};
      slot_upper_invalid_reg <= {RING_SLOTS{1'b0}};
      for (entry = 0; entry < RING_SLOTS; entry = entry + 1) begin
        slot_seq_reg[entry]    <= {SEQ_W{1'b0}};
        slot_index_reg[entry]  <= {SEGIDX_W{1'b0}};
        slot_rounds_reg[entry] <= {SROUND_W{1'b0}};
        slot_ws_reg[entry]     <= {WEIGHT_W{1'b0}};
        slot_wt_reg[entry]     <= {WEIGHT_W{1'b0}};
      end
    end else begin
      // admission
      if (seg_open_valid) begin
        slot_alloc_reg[open_slot]         <= 1'b1;
        slot_first_reg[open_slot]         <= seg_open_first;
        slot_last_reg[open_slot]          <= 1'b0;
        slot_closed_reg[open_slot]        <= 1'b0;
        slot_protocol_reg[open_slot]      <= 1'b0;
        slot_dispatched_reg[open_slot]    <= 1'b0;
        slot_committed_reg[open_slot]     <= 1'b0;
        slot_lower_done_reg[open_slot]    <= 1'b0;
        slot_lower_invalid_reg[open_slot] <= 1'b0;
        slot_upper_done_reg[open_slot]    <= 1'b0;
        slot_upper_invalid_reg[open_slot] <= 1'b0;
        slot_seq_reg[open_slot]           <= seg_open_seq;
        slot_index_reg[open_slot]         <= seg_open_index;
        slot_rounds_reg[open_slot]        <= {SROUND_W{1'b0}};
        slot_ws_reg[open_slot]            <= seg_open_ws;
        slot_wt_reg[open_slot]            <= seg_open_wt;
      end

      // segment complete
      if (seg_close_valid) begin
        slot_closed_reg[close_slot]   <= 1'b1;
        slot_last_reg[close_slot]     <= seg_close_last;
        slot_protocol_reg[close_slot] <= seg_close_protocol;
        slot_rounds_reg[close_slot]   <= seg_close_rounds;
      end

      // A window done
      if (lower_done_valid) begin
        slot_lower_done_reg[lower_done_slot]    <= 1'b1;
        slot_lower_invalid_reg[lower_done_slot] <= done_invalid;
      end
      if (upper_done_valid) begin
        slot_upper_done_reg[upper_done_slot]    <= 1'b1;
        slot_upper_invalid_reg[upper_done_slot] <= done_invalid;
      end

      // dispatch
      if (pick) slot_dispatched_reg[pick_slot] <= 1'b1;

      // commit
      if (commit_hit) slot_committed_reg[commit_slot] <= 1'b1;
      if (release_own) slot_alloc_reg[commit_slot] <= 1'b0;
      if (release_prev) slot_alloc_reg[commit_prev] <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  reg [SUM_W-1:0] ready_count;
  reg [SUM_W-1:0] alloc_count;

  always @* begin : count_slots
    integer count_index;
    ready_count = {SUM_W{1'b0}};
    alloc_count = {SUM_W{1'b0}};
    for (count_index = 0; count_index < RING_SLOTS; count_index = count_index + 1) begin
      ready_count = ready_count + {{(SUM_W - 1) {1'b0}}, ready[count_index]};
      alloc_count = alloc_count + {{(SUM_W - 1) {1'b0}}, slot_alloc_reg[count_index]};
    end
    if (window_held) ready_count = ready_count + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg     <= {RING_SLOTS{1'b0}};
      head_slot_reg <= {SLOT_W{1'b0}};
      waiting_reg   <= {WAITING_W{1'b0}};
      occupancy_reg <= {(SLOT_W + 1) {1'b0}};
    end else begin
      ready_reg     <= ready;
      occupancy_reg <= alloc_count[SLOT_W:0];
      if (ready_count > WAITING_LIMIT) waiting_reg <= WAITING_LIMIT[WAITING_W-1:0];
      else waiting_reg <= ready_count[WAITING_W-1:0];
      if (commit_hit) head_slot_reg <= commit_slot + 1'b1;
    end
  end

  assign windows_waiting = waiting_reg;
  assign ring_occupancy  = occupancy_reg;

endmodule
