// ============================================================================
// cq_engine_fusion.v : fusion of newly full edges and cluster union
// ============================================================================

module cq_engine_fusion #(
    parameter integer D               = 17,
    parameter integer CHECK_TYPE      = 0,
    parameter integer MAX_DEFECTS     = 1024,
    parameter integer RING_SLOTS      = 8,
    parameter integer WROUND_BITS     = $clog2(3 * D + 1),
    parameter integer NODE_BITS       = WROUND_BITS + $clog2((D * D - 1) / 2),
    parameter integer NODE_ADDR_BITS  = $clog2(3 * D * ((D * D - 1) / 2)),
    parameter integer DEFECT_BITS     = $clog2(MAX_DEFECTS),
    parameter integer TAG_BITS        = 8,
    parameter integer DIR_COUNT       = 6,
    parameter integer NODE_ENTRY_BITS = TAG_BITS + DEFECT_BITS,
    parameter integer CL_BITS         = 4 * NODE_BITS + 2 * DEFECT_BITS + 9,
    parameter integer FUSION_BITS     = NODE_BITS + DIR_COUNT + DEFECT_BITS,
    parameter integer LIST_ADDR_BITS  = DEFECT_BITS + 2,
    parameter integer FCOUNT_BITS     = NODE_ADDR_BITS + 1
) (
    input                        clk,
    input                        rst_n,
    input  [       TAG_BITS-1:0] cur_tag,
    input  [    WROUND_BITS-1:0] rounds,
    input                        start,
    input  [    FCOUNT_BITS-1:0] fusion_len,
    input  [ LIST_ADDR_BITS-1:0] append_addr,
    output                       done,
    output                       union_append,
    output                       root_walk,
    output                       root_found,
    output [    DEFECT_BITS-1:0] walk_cur,
    output                       node_en,
    output                       node_we,
    output [ NODE_ADDR_BITS-1:0] node_addr,
    output [NODE_ENTRY_BITS-1:0] node_wdata,
    input  [NODE_ENTRY_BITS-1:0] node_rdata,
    output                       cl_en,
    output                       cl_we,
    output [    DEFECT_BITS-1:0] cl_addr,
    output [        CL_BITS-1:0] cl_wdata,
    input  [        CL_BITS-1:0] cl_rdata,
    output                       link_en,
    output [ NODE_ADDR_BITS-1:0] link_addr,
    output [      NODE_BITS-1:0] link_wdata,
    output                       fl_en,
    output [ NODE_ADDR_BITS-1:0] fl_addr,
    input  [    FUSION_BITS-1:0] fl_rdata,
    output                       ol_we,
    output [ LIST_ADDR_BITS-1:0] ol_waddr,
    output [    DEFECT_BITS-1:0] ol_wdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"
  `include "cq_flat_addr.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam integer FU_W = 4;
  localparam [FU_W-1:0] FU_IDLE = 4'd0;
  localparam [FU_W-1:0] FU_NEXT = 4'd1;
  localparam [FU_W-1:0] FU_ENTRY = 4'd2;
  localparam [FU_W-1:0] FU_DIR = 4'd3;
  localparam [FU_W-1:0] FU_ROOT_A = 4'd4;
  localparam [FU_W-1:0] FU_MEET = 4'd5;
  localparam [FU_W-1:0] FU_JOIN = 4'd6;
  localparam [FU_W-1:0] FU_READ_B = 4'd7;
  localparam [FU_W-1:0] FU_ROOT_B = 4'd8;
  localparam [FU_W-1:0] FU_UNION = 4'd9;
  localparam [FU_W-1:0] FU_LOSER = 4'd10;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg [FU_W-1:0] state_reg;
  reg [FCOUNT_BITS-1:0] fu_idx_reg;
  reg pre_entry_reg;
  reg fetch_pending_reg;
  reg [FUSION_W-1:0] fetch_data_reg;
  reg [NODE_W-1:0] fu_node_reg;
  reg [NUM_DIRS-1:0] fu_mask_reg;
  reg [DEFECT_W-1:0] fu_hint_reg;
  reg [DIR_W-1:0] fu_dir_reg;
  reg fu_bnd_reg;
  reg [NODE_W-1:0] fu_other_reg;
  reg [DEFECT_W-1:0] walk_reg;
  reg [DEFECT_W-1:0] ptr_reg;
  reg [DEFECT_W-1:0] root_a_reg;
  reg [DEFECT_W-1:0] root_b_reg;
  reg [CL_W-1:0] entry_a_reg;
  reg [CL_W-1:0] entry_b_reg;

  // --------------------------------------------------------------------------
  // Edge decode and cluster updates
  // --------------------------------------------------------------------------
  wire [DIR_W-1:0] pick_dir;
  wire pick_bnd;
  wire [NODE_W-1:0] pick_other;
  wire [CL_W-1:0] entry_bounded;
  wire [CL_W-1:0] entry_joined;
  wire [CL_W-1:0] entry_merged;
  wire [CL_W-1:0] entry_lost;
  wire [DEFECT_W-1:0] winner;
  wire [DEFECT_W-1:0] loser;
  wire merge_link;
  wire [NODE_W-1:0] merge_tail;
  wire [NODE_W-1:0] merge_head;

  cq_uf_merge #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_merge (
      .fu_node      (fu_node_reg),
      .fu_mask      (fu_mask_reg),
      .fu_dir       (fu_dir_reg),
      .fu_other     (fu_other_reg),
      .rounds       (rounds),
      .root_entry   (cl_rdata),
      .entry_a      (entry_a_reg),
      .entry_b      (entry_b_reg),
      .root_a       (root_a_reg),
      .root_b       (root_b_reg),
      .pick_dir     (pick_dir),
      .pick_bnd     (pick_bnd),
      .pick_other   (pick_other),
      .entry_bounded(entry_bounded),
      .entry_joined (entry_joined),
      .entry_merged (entry_merged),
      .entry_lost   (entry_lost),
      .winner       (winner),
      .loser        (loser),
      .merge_link   (merge_link),
      .merge_tail   (merge_tail),
      .merge_head   (merge_head)
  );

  // --------------------------------------------------------------------------
  // Root walks
  // --------------------------------------------------------------------------
  // The parent pointer read from the cluster table is the next address of
  // the same table, with a compare and no arithmetic. Every other table
  // address is taken from a register.
  wire [DEFECT_W-1:0] cl_rparent = cl_rdata[CL_PARENT+:DEFECT_W];
  wire found = (cl_rparent == walk_reg);
  wire in_root_a = (state_reg == FU_ROOT_A);
  wire in_root_b = (state_reg == FU_ROOT_B);
  wire [TAG_W-1:0] node_rtag = node_rdata[DEFECT_W+:TAG_W];
  wire [DEFECT_W-1:0] node_rptr = node_rdata[DEFECT_W-1:0];
  wire [NODE_W-1:0] a_tail = entry_a_reg[CL_TAIL+:NODE_W];
  wire a_live = entry_a_reg[CL_LIVE];
  wire roots_differ = (root_a_reg != root_b_reg);
  wire mask_left = (fu_mask_reg != {NUM_DIRS{1'b0}});

  // Each edge ends in one of these cases
  wire edge_done = (in_root_a && found && fu_bnd_reg)
      || (state_reg == FU_JOIN)
      || ((state_reg == FU_UNION) && !roots_differ)
      || (state_reg == FU_LOSER);

  // --------------------------------------------------------------------------
  // Entry prefetch
  // --------------------------------------------------------------------------
  // The entry read ahead waits in a register, because the RAM output is
  // only valid in the cycle after the read.
  wire [FUSION_W-1:0] entry_data = fetch_pending_reg ? fl_rdata : fetch_data_reg;

  always @(posedge clk) begin
    if (!rst_n) fetch_pending_reg <= 1'b0;
    else fetch_pending_reg <= fl_en;
  end

  always @(posedge clk) begin
    if (fetch_pending_reg) fetch_data_reg <= fl_rdata;
  end

  // --------------------------------------------------------------------------
  // State machine
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= FU_IDLE;
      fu_idx_reg    <= {FCOUNT_BITS{1'b0}};
      pre_entry_reg <= 1'b0;
      fu_mask_reg   <= {NUM_DIRS{1'b0}};
    end else begin
      case (state_reg)
        FU_NEXT: begin
          if (fu_idx_reg == fusion_len) begin
            state_reg <= FU_IDLE;
          end else begin
            fu_idx_reg <= fu_idx_reg + 1'b1;
            state_reg  <= FU_ENTRY;
          end
        end

        // the next entry is read while this one is taken
        FU_ENTRY: begin
          fu_node_reg   <= entry_data[FUSION_W-1-:NODE_W];
          fu_mask_reg   <= entry_data[DEFECT_W+:NUM_DIRS];
          fu_hint_reg   <= entry_data[DEFECT_W-1:0];
          pre_entry_reg <= (fu_idx_reg != fusion_len);
          if (fu_idx_reg != fusion_len) fu_idx_reg <= fu_idx_reg + 1'b1;
          state_reg <= FU_DIR;
        end

        FU_DIR: begin
          fu_dir_reg   <= pick_dir;
          fu_bnd_reg   <= pick_bnd;
          fu_other_reg <= pick_other;
          fu_mask_reg  <= fu_mask_reg & ~({{(NUM_DIRS - 1) {1'b0}}, 1'b1} << pick_dir);
          walk_reg     <= fu_hint_reg;
          state_reg    <= FU_ROOT_A;
        end

        FU_ROOT_A: begin
          if (found) begin
            root_a_reg  <= walk_reg;
            entry_a_reg <= cl_rdata;
            if (!fu_bnd_reg) state_reg <= FU_MEET;
          end else begin
            walk_reg <= cl_rparent;
          end
        end

        FU_MEET: begin
          ptr_reg   <= node_rptr;
          walk_reg  <= node_rptr;
          state_reg <= (node_rtag == cur_tag) ? FU_READ_B : FU_JOIN;
        end

        FU_READ_B: begin
          state_reg <= FU_ROOT_B;
        end

        FU_ROOT_B: begin
          if (found) begin
            root_b_reg  <= walk_reg;
            entry_b_reg <= cl_rdata;
            state_reg   <= FU_UNION;
          end else begin
            walk_reg <= cl_rparent;
          end
        end

        FU_UNION: begin
          if (roots_differ) state_reg <= FU_LOSER;
        end

        default: begin
        end
      endcase

      // next direction, next entry or the end of the list
      if (edge_done) begin
        if (mask_left) state_reg <= FU_DIR;
        else if (pre_entry_reg) state_reg <= FU_ENTRY;
        else state_reg <= FU_NEXT;
      end

      if (start) begin
        fu_idx_reg <= {FCOUNT_BITS{1'b0}};
        state_reg  <= FU_NEXT;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table requests
  // --------------------------------------------------------------------------
  wire in_dir = (state_reg == FU_DIR);
  wire in_join = (state_reg == FU_JOIN);
  wire in_union = (state_reg == FU_UNION);
  wire in_loser = (state_reg == FU_LOSER);
  wire in_read_b = (state_reg == FU_READ_B);
  wire bounded_write = in_root_a && found && fu_bnd_reg;
  wire fetch_entry = ((state_reg == FU_NEXT) && (fu_idx_reg != fusion_len))
      || ((state_reg == FU_ENTRY) && (fu_idx_reg != fusion_len));
  reg [DEFECT_W-1:0] cl_addr_sel;
  reg [CL_W-1:0] cl_wdata_sel;

  always @(*) begin
    cl_addr_sel  = walk_reg;
    cl_wdata_sel = entry_bounded;
    if (in_dir) cl_addr_sel = fu_hint_reg;
    else if ((in_root_a || in_root_b) && !found) cl_addr_sel = cl_rparent;
    if (in_join) begin
      cl_addr_sel  = root_a_reg;
      cl_wdata_sel = entry_joined;
    end
    if (in_union) begin
      cl_addr_sel  = winner;
      cl_wdata_sel = entry_merged;
    end
    if (in_loser) begin
      cl_addr_sel  = loser;
      cl_wdata_sel = entry_lost;
    end
  end

  // The node of the far end is read on every cycle of the first root walk,
  // so its enable comes from flops.
  assign node_en = (in_root_a && !fu_bnd_reg) || in_join || (in_union && (ptr_reg != root_b_reg));
  assign node_we = in_join || in_union;
  assign node_addr = flat_addr(fu_other_reg);
  assign node_wdata = {cur_tag, in_join ? root_a_reg : root_b_reg};

  assign cl_en        = in_dir || ((in_root_a || in_root_b) && !found) || bounded_write
      || in_read_b || in_join || (in_union && roots_differ) || in_loser;
  assign cl_we = bounded_write || in_join || in_union || in_loser;
  assign cl_addr = cl_addr_sel;
  assign cl_wdata = cl_wdata_sel;

  assign link_en = (in_join && a_live) || (in_union && roots_differ && merge_link);
  assign link_addr = in_join ? flat_addr(a_tail) : flat_addr(merge_tail);
  assign link_wdata = in_join ? fu_other_reg : merge_head;

  assign fl_en = fetch_entry;
  assign fl_addr = fu_idx_reg[NODE_ADDR_W-1:0];

  assign ol_we = in_union && roots_differ;
  assign ol_waddr = append_addr;
  assign ol_wdata = winner;

  assign union_append = ol_we;
  assign done = (state_reg == FU_NEXT) && (fu_idx_reg == fusion_len);
  assign root_walk = in_root_a || in_root_b;
  assign root_found = found;
  assign walk_cur = walk_reg;

endmodule
