// ============================================================================
// cq_uf_merge.v : fusion edge decode and union-find entry updates
// ============================================================================

module cq_uf_merge #(
    parameter  integer D           = 17,
    parameter  integer CHECK_TYPE  = 0,
    parameter  integer MAX_DEFECTS = 1024,
    parameter  integer RING_SLOTS  = 8,
    localparam integer WROUND_BITS = $clog2(3 * D + 1),
    localparam integer NODE_BITS   = WROUND_BITS + $clog2((D * D - 1) / 2),
    localparam integer DEFECT_BITS = $clog2(MAX_DEFECTS),
    localparam integer DIR_BITS    = 3,
    localparam integer DIR_COUNT   = 6,
    localparam integer CL_BITS     = 4 * NODE_BITS + 2 * DEFECT_BITS + 9
) (
    input      [  NODE_BITS-1:0] fu_node,
    input      [  DIR_COUNT-1:0] fu_mask,
    input      [   DIR_BITS-1:0] fu_dir,
    input      [  NODE_BITS-1:0] fu_other,
    input      [WROUND_BITS-1:0] rounds,
    // its boundary flag is replaced, never read
    /* verilator lint_off UNUSEDSIGNAL */
    input      [    CL_BITS-1:0] root_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input      [    CL_BITS-1:0] entry_a,
    input      [    CL_BITS-1:0] entry_b,
    input      [DEFECT_BITS-1:0] root_a,
    input      [DEFECT_BITS-1:0] root_b,
    output reg [   DIR_BITS-1:0] pick_dir,
    output reg                   pick_bnd,
    output reg [  NODE_BITS-1:0] pick_other,
    output     [    CL_BITS-1:0] entry_bounded,
    output     [    CL_BITS-1:0] entry_joined,
    output     [    CL_BITS-1:0] entry_merged,
    output     [    CL_BITS-1:0] entry_lost,
    output     [DEFECT_BITS-1:0] winner,
    output     [DEFECT_BITS-1:0] loser,
    output                       merge_link,
    output     [  NODE_BITS-1:0] merge_tail,
    output     [  NODE_BITS-1:0] merge_head
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Root entries
  // --------------------------------------------------------------------------
  wire [NODE_W-1:0] a_node = entry_a[CL_NODE+:NODE_W];
  wire [DCOUNT_W-1:0] a_size = entry_a[CL_SIZE+:DCOUNT_W];
  wire a_parity = entry_a[CL_PARITY];
  wire a_boundary = entry_a[CL_BOUNDARY];
  wire [BEDGE_W-1:0] a_bedge = entry_a[CL_BEDGE+:BEDGE_W];
  wire [NODE_W-1:0] a_head = entry_a[CL_HEAD+:NODE_W];
  wire [NODE_W-1:0] a_tail = entry_a[CL_TAIL+:NODE_W];
  wire a_live = entry_a[CL_LIVE];
  wire [1:0] a_seen = entry_a[CL_SEEN+:2];

  wire [NODE_W-1:0] b_node = entry_b[CL_NODE+:NODE_W];
  wire [DCOUNT_W-1:0] b_size = entry_b[CL_SIZE+:DCOUNT_W];
  wire b_parity = entry_b[CL_PARITY];
  wire b_boundary = entry_b[CL_BOUNDARY];
  wire [BEDGE_W-1:0] b_bedge = entry_b[CL_BEDGE+:BEDGE_W];
  wire [NODE_W-1:0] b_head = entry_b[CL_HEAD+:NODE_W];
  wire [NODE_W-1:0] b_tail = entry_b[CL_TAIL+:NODE_W];
  wire b_live = entry_b[CL_LIVE];

  // --------------------------------------------------------------------------
  // Fusion edge decode
  // --------------------------------------------------------------------------
  wire [WROUND_W-1:0] fu_round = fu_node[NODE_W-1:STAB_W];
  wire [STAB_W-1:0] fu_stab = fu_node[STAB_W-1:0];
  wire [7:0] rom_kind;
  wire [4*STAB_W-1:0] rom_neighbour;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] rom_dir_bank;
  wire [7:0] rom_bank_dir;
  wire [4*$clog2(((D+1)/2)*((D+1)/2))-1:0] rom_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  cq_stab_rom #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_rom (
      .stabilizer   (fu_stab),
      .dir_kind     (rom_kind),
      .dir_neighbour(rom_neighbour),
      .dir_bank     (rom_dir_bank),
      .bank_dir     (rom_bank_dir),
      .bank_offset  (rom_offset)
  );

  always @(*) begin : p_pick
    integer k;
    pick_dir = DIR_NONE;
    for (k = NUM_DIRS - 1; k >= 0; k = k - 1) begin
      if (fu_mask[k]) pick_dir = k[DIR_W-1:0];
    end
    pick_bnd   = 1'b0;
    pick_other = fu_node;
    case (pick_dir)
      DIR_PREV: begin
        pick_bnd   = (fu_round == {WROUND_W{1'b0}});
        pick_other = {fu_round - 1'b1, fu_stab};
      end
      DIR_NEXT: begin
        pick_bnd   = (fu_round == rounds - 1'b1);
        pick_other = {fu_round + 1'b1, fu_stab};
      end
      default: begin
        pick_bnd   = (rom_kind[pick_dir[1:0]*2+:2] == EDGE_BOUNDARY);
        pick_other = {fu_round, rom_neighbour[pick_dir[1:0]*STAB_W+:STAB_W]};
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Cluster updates
  // --------------------------------------------------------------------------
  wire [BEDGE_W-1:0] touch_edge = {fu_node, fu_dir};
  wire [BEDGE_W-1:0] root_bedge = root_entry[CL_BEDGE+:BEDGE_W];
  assign entry_bounded = {
    root_entry[CL_W-1:CL_BEDGE+BEDGE_W],
    (touch_edge < root_bedge) ? touch_edge : root_bedge,
    1'b1,
    root_entry[CL_PARITY:0]
  };

  assign entry_joined = pack_entry(
      a_node,
      root_a,
      a_size,
      a_parity,
      a_boundary,
      a_bedge,
      a_live ? a_head : fu_other,
      fu_other,
      1'b1,
      a_seen
  );

  wire a_wins = (a_size > b_size) || ((a_size == b_size) && (root_a < root_b));
  assign winner = a_wins ? root_a : root_b;
  assign loser  = a_wins ? root_b : root_a;
  wire [NODE_W-1:0] win_head = a_wins ? a_head : b_head;
  wire [NODE_W-1:0] win_tail = a_wins ? a_tail : b_tail;
  wire win_live = a_wins ? a_live : b_live;
  wire [NODE_W-1:0] lose_head = a_wins ? b_head : a_head;
  wire [NODE_W-1:0] lose_tail = a_wins ? b_tail : a_tail;
  wire lose_live = a_wins ? b_live : a_live;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CL_W-1:0] lose_entry = a_wins ? entry_b : entry_a;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_merged = pack_entry(
      a_wins ? a_node : b_node,
      winner,
      a_size + b_size,
      a_parity ^ b_parity,
      a_boundary | b_boundary,
      (a_bedge < b_bedge) ? a_bedge : b_bedge,
      win_live ? win_head : lose_head,
      lose_live ? lose_tail : win_tail,
      win_live | lose_live,
      2'b00
  );

  assign entry_lost = {lose_entry[CL_W-1:CL_PARENT+DEFECT_W], winner, lose_entry[CL_PARENT-1:0]};

  assign merge_link = win_live && lose_live;
  assign merge_tail = win_tail;
  assign merge_head = lose_head;

endmodule
