// ============================================================================
// cq_dispatch_art.v : artificial vector store of the seam slots
// ============================================================================

module cq_dispatch_art #(
    parameter integer D           = 17,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input                                      clk,
    input                                      rst_n,
    // vectors from the engines
    input  [                  NUM_ENGINES-1:0] art_valid,
    output [                  NUM_ENGINES-1:0] art_ready,
    input  [               NUM_ENGINES*16-1:0] art_seq,
    input  [                  NUM_ENGINES-1:0] art_invalid,
    input  [NUM_ENGINES*((D * D - 1) / 2)-1:0] art_below,
    input  [NUM_ENGINES*((D * D - 1) / 2)-1:0] art_above,
    // slot fields
    input  [                   RING_SLOTS-1:0] slot_alloc,
    input  [                   RING_SLOTS-1:0] slot_seam,
    input  [                   RING_SLOTS-1:0] slot_last,
    input  [                RING_SLOTS*16-1:0] slot_seq,
    // A window done
    output                                     lower_done_valid,
    output [           $clog2(RING_SLOTS)-1:0] lower_done_slot,
    output                                     upper_done_valid,
    output [           $clog2(RING_SLOTS)-1:0] upper_done_slot,
    output                                     done_invalid,
    // vectors of the window being built
    input                                      read_enable,
    input  [           $clog2(RING_SLOTS)-1:0] read_slot,
    output [              (D * D - 1) / 2-1:0] first_vector,
    output [              (D * D - 1) / 2-1:0] last_vector
);

  // verilator lint_off UNUSEDPARAM
  `include "cq_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // --------------------------------------------------------------------------
  // Engine grant
  // --------------------------------------------------------------------------
  // One engine is granted per cycle from a registered grant, so the engine
  // outputs only pass through the target check on their way to the RAMs.
  reg  [NUM_ENGINES-1:0] art_grant_reg;
  reg  [NUM_ENGINES-1:0] art_grant_next;
  reg  [      SEQ_W-1:0] art_sel_seq;
  reg                    art_sel_invalid;
  reg  [  NUM_STABS-1:0] art_sel_below;
  reg  [  NUM_STABS-1:0] art_sel_above;
  wire [NUM_ENGINES-1:0] art_take = art_valid & art_grant_reg;
  wire                   art_write = |art_take;

  always @* begin : art_select
    integer select_engine;
    art_sel_seq     = {SEQ_W{1'b0}};
    art_sel_invalid = 1'b0;
    art_sel_below   = {NUM_STABS{1'b0}};
    art_sel_above   = {NUM_STABS{1'b0}};
    for (select_engine = 0; select_engine < NUM_ENGINES; select_engine = select_engine + 1) begin
      if (art_grant_reg[select_engine]) begin
        art_sel_seq     = art_sel_seq | art_seq[select_engine*SEQ_W+:SEQ_W];
        art_sel_invalid = art_sel_invalid | art_invalid[select_engine];
        art_sel_below   = art_sel_below | art_below[select_engine*NUM_STABS+:NUM_STABS];
        art_sel_above   = art_sel_above | art_above[select_engine*NUM_STABS+:NUM_STABS];
      end
    end
  end

  always @* begin : art_lowest
    integer grant_engine;
    art_grant_next = {NUM_ENGINES{1'b0}};
    for (grant_engine = NUM_ENGINES - 1; grant_engine >= 0; grant_engine = grant_engine - 1) begin
      if (art_valid[grant_engine] && !art_take[grant_engine]) begin
        art_grant_next               = {NUM_ENGINES{1'b0}};
        art_grant_next[grant_engine] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) art_grant_reg <= {NUM_ENGINES{1'b0}};
    else art_grant_reg <= art_grant_next;
  end

  assign art_ready = art_grant_reg;

  // --------------------------------------------------------------------------
  // Target seams
  // --------------------------------------------------------------------------
  // The seam above takes the above vector into its first round, and the seam
  // below takes the below vector into its last round. A target that is not a
  // seam of the same experiment holding the expected number is left alone.
  wire [SEQ_W-1:0] above_seq = art_sel_seq + 1'b1;
  wire [SEQ_W-1:0] below_seq = art_sel_seq - 1'b1;
  wire [SLOT_W-1:0] above_slot = above_seq[SLOT_W-1:0];
  wire [SLOT_W-1:0] below_slot = below_seq[SLOT_W-1:0];
  wire above_target = slot_alloc[above_slot] && slot_seam[above_slot] &&
      (slot_seq[above_slot*SEQ_W+:SEQ_W] == above_seq);
  wire below_target = slot_alloc[below_slot] && slot_seam[below_slot] &&
      !slot_last[below_slot] && (slot_seq[below_slot*SEQ_W+:SEQ_W] == below_seq);
  wire above_hit = art_write && above_target;
  wire below_hit = art_write && below_target;
  wire first_we = above_hit && !art_sel_invalid;
  wire last_we = below_hit && !art_sel_invalid;

  assign lower_done_valid = above_hit;
  assign lower_done_slot  = above_slot;
  assign upper_done_valid = below_hit;
  assign upper_done_slot  = below_slot;
  assign done_invalid     = art_sel_invalid;

  // --------------------------------------------------------------------------
  // Vector RAMs
  // --------------------------------------------------------------------------
  cq_ram_1r1w #(
      .WIDTH(NUM_STABS),
      .DEPTH(RING_SLOTS)
  ) u_first_vectors (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_slot),
      .rdata(first_vector),
      .we   (first_we),
      .waddr(above_slot),
      .wdata(art_sel_above)
  );

  cq_ram_1r1w #(
      .WIDTH(NUM_STABS),
      .DEPTH(RING_SLOTS)
  ) u_last_vectors (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_slot),
      .rdata(last_vector),
      .we   (last_we),
      .waddr(below_slot),
      .wdata(art_sel_below)
  );

endmodule
