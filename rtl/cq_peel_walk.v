// ============================================================================
// cq_peel_walk.v : reverse visit walk and ownership filter
// ============================================================================

module cq_peel_walk #(
    parameter integer D = 17,
    parameter integer CHECK_TYPE = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS = 8,
    // port widths, the same as those of cq_defs.vh
    localparam integer TAG_W = 8,
    localparam integer ENTRY_W = TAG_W + 5,
    localparam integer ROUND_BITS = $clog2(3 * D + 1),
    localparam integer NODE_BITS = ROUND_BITS + $clog2((D * D - 1) / 2),
    localparam integer ADDR_BITS = $clog2(3 * D * ((D * D - 1) / 2)),
    localparam integer STABS = (D * D - 1) / 2
) (
    input                   clk,
    input                   rst_n,
    input                   start,
    input  [     TAG_W-1:0] tag,
    input  [   ADDR_BITS:0] visit_count,
    input  [ROUND_BITS-1:0] rounds,
    input  [ROUND_BITS-1:0] core_first,
    input  [ROUND_BITS-1:0] core_last,
    output                  done,
    output [       D*D-1:0] frame,
    output                  flip,
    output [     STABS-1:0] art_below,
    output [     STABS-1:0] art_above,
    output                  internal_error,
    output                  link_rd_en,
    output [ ADDR_BITS-1:0] link_rd_addr,
    input  [ NODE_BITS-1:0] link_rd_data,
    output                  state_rd_en,
    output [ ADDR_BITS-1:0] state_rd_addr,
    input  [   ENTRY_W-1:0] state_rd_data,
    output                  toggle_rd_en,
    output [ ADDR_BITS-1:0] toggle_rd_addr,
    input                   toggle_rd_data,
    output                  toggle_wr_en,
    output [ ADDR_BITS-1:0] toggle_wr_addr,
    output                  toggle_wr_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_geometry.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Fields
  // ==========================================================================

  localparam integer COUNT_W = NODE_ADDR_W + 1;
  localparam integer STATE_MARK = DIR_W;
  localparam integer ORDER_DEPTH = 4;
  localparam integer ORDER_PTR_W = 2;

  localparam [ORDER_PTR_W:0] ORDER_FULL = ORDER_DEPTH[ORDER_PTR_W:0];
  localparam [NODE_ADDR_W-1:0] STABS_STEP = NUM_STABS[NODE_ADDR_W-1:0];

  function [NODE_ADDR_W-1:0] round_base;
    input [WROUND_W-1:0] round;
    begin
      round_base = {{(NODE_ADDR_W - WROUND_W) {1'b0}}, round} * STABS_STEP;
    end
  endfunction

  // ==========================================================================
  // Geometry tables
  // ==========================================================================

  wire [           7:0] rom_kind     [0:NUM_STABS-1];
  wire [  4*STAB_W-1:0] rom_neighbour[0:NUM_STABS-1];
  wire [ 4*QUBIT_W-1:0] rom_qubit    [0:NUM_STABS-1];
  wire [NUM_QUBITS-1:0] observable;

  genvar gs, gd, gq;
  generate
    for (gs = 0; gs < NUM_STABS; gs = gs + 1) begin : g_stab
      for (gd = 0; gd < 4; gd = gd + 1) begin : g_dir
        localparam integer KIND = cq_edge_kind(gs, gd);
        localparam integer NEIGHBOUR = (KIND == 1) ? cq_edge_stab(gs, gd) : 0;
        localparam integer QUBIT = (KIND != 0) ? cq_edge_qubit(gs, gd) : 0;
        assign rom_kind[gs][2*gd+:2]                = KIND[1:0];
        assign rom_neighbour[gs][STAB_W*gd+:STAB_W] = NEIGHBOUR[STAB_W-1:0];
        assign rom_qubit[gs][QUBIT_W*gd+:QUBIT_W]   = QUBIT[QUBIT_W-1:0];
      end
    end
    for (gq = 0; gq < NUM_QUBITS; gq = gq + 1) begin : g_observable
      localparam integer OBSERVABLE = cq_qubit_observable(gq);
      assign observable[gq] = (OBSERVABLE != 0);
    end
  endgenerate

  // ==========================================================================
  // Registers
  // ==========================================================================

  reg active_reg;
  reg [COUNT_W-1:0] remaining_reg;
  reg order_valid_reg;

  reg [WROUND_W-1:0] order_round_reg[0:ORDER_DEPTH-1];
  reg [STAB_W-1:0] order_stab_reg[0:ORDER_DEPTH-1];
  reg [NODE_ADDR_W-1:0] order_base_reg[0:ORDER_DEPTH-1];
  reg [NODE_ADDR_W-1:0] order_addr_reg[0:ORDER_DEPTH-1];
  reg [ORDER_PTR_W-1:0] order_rd_ptr_reg;
  reg [ORDER_PTR_W-1:0] order_wr_ptr_reg;
  reg [ORDER_PTR_W:0] order_count_reg;

  reg peel_valid_reg;
  reg [WROUND_W-1:0] peel_round_reg;
  reg [STAB_W-1:0] peel_stab_reg;
  reg [NODE_ADDR_W-1:0] peel_base_reg;
  reg [NODE_ADDR_W-1:0] peel_addr_reg;

  reg acc_valid_reg;
  reg [NODE_ADDR_W-1:0] acc_addr_reg;
  reg acc_parity_reg;
  reg flushed_valid_reg;
  reg [NODE_ADDR_W-1:0] flushed_addr_reg;

  reg emit_valid_reg;
  reg [WROUND_W-1:0] emit_round_reg;
  reg [STAB_W-1:0] emit_stab_reg;
  reg [DIR_W-1:0] emit_dir_reg;

  reg frame_valid_reg;
  reg [QUBIT_W-1:0] frame_qubit_reg;
  reg below_valid_reg;
  reg above_valid_reg;
  reg [STAB_W-1:0] art_stab_reg;

  reg [NUM_QUBITS-1:0] frame_reg;
  reg flip_reg;
  reg [NUM_STABS-1:0] art_below_reg;
  reg [NUM_STABS-1:0] art_above_reg;
  reg internal_reg;
  reg done_reg;

  // ==========================================================================
  // Visit order, read backwards into a small queue
  // ==========================================================================
  // Reads are issued against queue credit, so a stalled state read never
  // loses link data.

  wire [COUNT_W-1:0] order_index = remaining_reg - 1'b1;
  wire [ORDER_PTR_W:0] order_reserved = order_count_reg + {{ORDER_PTR_W{1'b0}}, order_valid_reg};
  wire                   order_issue = active_reg && (remaining_reg != {COUNT_W{1'b0}}) &&
                                       (order_reserved < ORDER_FULL);

  assign link_rd_en   = order_issue;
  assign link_rd_addr = order_index[NODE_ADDR_W-1:0];

  wire [WROUND_W-1:0] link_round = link_rd_data[NODE_W-1:STAB_W];
  wire [STAB_W-1:0] link_stab = link_rd_data[STAB_W-1:0];
  wire [NODE_ADDR_W-1:0] link_base = round_base(link_round);

  // ==========================================================================
  // State and toggle reads
  // ==========================================================================
  // A toggle write owns the toggle port in its cycle, so both reads of the
  // next node wait for one cycle.

  wire read_go = (order_count_reg != 0) && !flushed_valid_reg;

  assign state_rd_en    = read_go;
  assign state_rd_addr  = order_addr_reg[order_rd_ptr_reg];
  assign toggle_rd_en   = read_go;
  assign toggle_rd_addr = order_addr_reg[order_rd_ptr_reg];

  // ==========================================================================
  // Peel
  // ==========================================================================
  // Toggles of a parent are gathered in an accumulator. The children of one
  // node are contiguous in the visit order, so a parent leaves the
  // accumulator once and its toggle entry is written without a read. The
  // accumulator and the write in flight are forwarded to the node being
  // peeled, because its toggle read did not see them.

  wire [TAG_W-1:0] peel_tag = state_rd_data[ENTRY_W-1:ENTRY_W-TAG_W];
  wire peel_defect = (peel_tag == tag) && state_rd_data[STATE_MARK];
  wire [DIR_W-1:0] peel_dir = state_rd_data[DIR_W-1:0];
  wire acc_hit = peel_valid_reg && acc_valid_reg && (acc_addr_reg == peel_addr_reg);
  wire flushed_hit = flushed_valid_reg && (flushed_addr_reg == peel_addr_reg);
  wire peel_toggled = acc_hit ? acc_parity_reg : (flushed_hit | toggle_rd_data);
  wire peel_marked = peel_valid_reg && (peel_defect ^ peel_toggled);
  wire peel_root = (peel_dir == DIR_NONE);
  wire peel_emit = peel_marked && !peel_root;
  wire [7:0] peel_kind = rom_kind[peel_stab_reg];
  wire [4*STAB_W-1:0] peel_neighbour = rom_neighbour[peel_stab_reg];

  reg parent_node;
  reg [NODE_ADDR_W-1:0] parent_addr;

  always @(*) begin
    parent_node = 1'b0;
    parent_addr = peel_addr_reg;
    case (peel_dir)
      DIR_NW, DIR_NE, DIR_SW, DIR_SE: begin
        parent_node = (peel_kind[2*peel_dir[1:0]+:2] == EDGE_NODE);
        parent_addr = peel_base_reg +
            {{(NODE_ADDR_W - STAB_W) {1'b0}}, peel_neighbour[STAB_W*peel_dir[1:0]+:STAB_W]};
      end
      DIR_PREV: begin
        parent_node = (peel_round_reg != {WROUND_W{1'b0}});
        parent_addr = peel_addr_reg - STABS_STEP;
      end
      DIR_NEXT: begin
        parent_node = ({1'b0, peel_round_reg} + 1'b1 != {1'b0, rounds});
        parent_addr = peel_addr_reg + STABS_STEP;
      end
      default: parent_node = 1'b0;
    endcase
  end

  wire peel_toggle = peel_emit && parent_node;
  wire acc_keep = acc_valid_reg && !acc_hit;
  wire acc_same = acc_keep && (acc_addr_reg == parent_addr);
  wire flush = peel_toggle && !acc_same && acc_keep && acc_parity_reg;

  assign toggle_wr_en   = flushed_valid_reg;
  assign toggle_wr_addr = flushed_addr_reg;
  assign toggle_wr_data = 1'b1;

  // ==========================================================================
  // Ownership filter
  // ==========================================================================

  wire emit_spatial = !emit_dir_reg[2];
  wire [4*QUBIT_W-1:0] emit_qubits = rom_qubit[emit_stab_reg];
  wire [QUBIT_W-1:0] emit_qubit = emit_qubits[QUBIT_W*emit_dir_reg[1:0]+:QUBIT_W];
  wire [WROUND_W:0] emit_upper = {1'b0, emit_round_reg} + (emit_dir_reg == DIR_NEXT);
  wire emit_time_boundary = (emit_upper == {(WROUND_W + 1) {1'b0}}) ||
                            (emit_upper == {1'b0, rounds});
  wire [WROUND_W:0] core_first_wide = {1'b0, core_first};
  wire [WROUND_W:0] core_above = {1'b0, core_last} + 1'b1;
  wire commit_spatial = emit_valid_reg && emit_spatial && (emit_round_reg >= core_first) &&
                        (emit_round_reg <= core_last);
  wire commit_temporal = emit_valid_reg && !emit_spatial && !emit_time_boundary &&
                         (emit_upper >= core_first_wide) && (emit_upper <= core_above);
  wire commit_below = commit_temporal && (emit_upper == core_first_wide) &&
                      (core_first != {WROUND_W{1'b0}});
  wire commit_above = commit_temporal && (emit_upper == core_above);

  wire drained = !order_valid_reg && (order_count_reg == 0) && !peel_valid_reg &&
                 !emit_valid_reg && !frame_valid_reg && !below_valid_reg && !above_valid_reg &&
                 !flushed_valid_reg;
  wire walk_end = active_reg && !start && (remaining_reg == {COUNT_W{1'b0}}) && drained;

  // ==========================================================================
  // Order and read registers
  // ==========================================================================

  integer order_index_init;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= 1'b0;
      remaining_reg    <= {COUNT_W{1'b0}};
      order_valid_reg  <= 1'b0;
      order_rd_ptr_reg <= {ORDER_PTR_W{1'b0}};
      order_wr_ptr_reg <= {ORDER_PTR_W{1'b0}};
      order_count_reg  <= {(ORDER_PTR_W + 1) {1'b0}};
      peel_valid_reg   <= 1'b0;
      peel_round_reg   <= {WROUND_W{1'b0}};
      peel_stab_reg    <= {STAB_W{1'b0}};
      peel_base_reg    <= {NODE_ADDR_W{1'b0}};
      peel_addr_reg    <= {NODE_ADDR_W{1'b0}};
      for (
          order_index_init = 0;
          order_index_init < ORDER_DEPTH;
          order_index_init = order_index_init + 1
      ) begin
        order_round_reg[order_index_init] <= {WROUND_W{1'b0}};
        order_stab_reg[order_index_init]  <= {STAB_W{1'b0}};
        order_base_reg[order_index_init]  <= {NODE_ADDR_W{1'b0}};
        order_addr_reg[order_index_init]  <= {NODE_ADDR_W{1'b0}};
      end
    end else begin
      if (start) begin
        active_reg    <= 1'b1;
        remaining_reg <= visit_count;
      end else if (order_issue) begin
        remaining_reg <= order_index;
      end else if (walk_end) begin
        active_reg <= 1'b0;
      end
      order_valid_reg <= order_issue;

      if (order_valid_reg) begin
        order_round_reg[order_wr_ptr_reg] <= link_round;
        order_stab_reg[order_wr_ptr_reg] <= link_stab;
        order_base_reg[order_wr_ptr_reg] <= link_base;
        order_addr_reg[order_wr_ptr_reg]  <= link_base +
                                             {{(NODE_ADDR_W - STAB_W) {1'b0}}, link_stab};
        order_wr_ptr_reg <= order_wr_ptr_reg + 1'b1;
      end
      if (read_go) order_rd_ptr_reg <= order_rd_ptr_reg + 1'b1;
      order_count_reg <= order_count_reg + {{ORDER_PTR_W{1'b0}}, order_valid_reg} -
                         {{ORDER_PTR_W{1'b0}}, read_go};

      peel_valid_reg <= read_go;
      if (read_go) begin
        peel_round_reg <= order_round_reg[order_rd_ptr_reg];
        peel_stab_reg  <= order_stab_reg[order_rd_ptr_reg];
        peel_base_reg  <= order_base_reg[order_rd_ptr_reg];
        peel_addr_reg  <= order_addr_reg[order_rd_ptr_reg];
      end
    end
  end

  // ==========================================================================
  // Peel and result registers
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_reg     <= 1'b0;
      acc_addr_reg      <= {NODE_ADDR_W{1'b0}};
      acc_parity_reg    <= 1'b0;
      flushed_valid_reg <= 1'b0;
      flushed_addr_reg  <= {NODE_ADDR_W{1'b0}};
      emit_valid_reg    <= 1'b0;
      emit_round_reg    <= {WROUND_W{1'b0}};
      emit_stab_reg     <= {STAB_W{1'b0}};
      emit_dir_reg      <= DIR_NONE;
      frame_valid_reg   <= 1'b0;
      frame_qubit_reg   <= {QUBIT_W{1'b0}};
      below_valid_reg   <= 1'b0;
      above_valid_reg   <= 1'b0;
      art_stab_reg      <= {STAB_W{1'b0}};
      frame_reg         <= {NUM_QUBITS{1'b0}};
      flip_reg          <= 1'b0;
      art_below_reg     <= {NUM_STABS{1'b0}};
      art_above_reg     <= {NUM_STABS{1'b0}};
      internal_reg      <= 1'b0;
      done_reg          <= 1'b0;
    end else begin
      done_reg <= 1'b0;

      // peel
      if (start) begin
        acc_valid_reg <= 1'b0;
      end else if (peel_toggle) begin
        if (acc_same) begin
          acc_parity_reg <= !acc_parity_reg;
        end else begin
          acc_valid_reg  <= 1'b1;
          acc_addr_reg   <= parent_addr;
          acc_parity_reg <= 1'b1;
        end
      end else if (acc_hit) begin
        acc_valid_reg <= 1'b0;
      end
      flushed_valid_reg <= flush;
      flushed_addr_reg  <= acc_addr_reg;
      emit_valid_reg    <= peel_emit;
      emit_round_reg    <= peel_round_reg;
      emit_stab_reg     <= peel_stab_reg;
      emit_dir_reg      <= peel_dir;

      // filter
      frame_valid_reg   <= commit_spatial;
      frame_qubit_reg   <= emit_qubit;
      below_valid_reg   <= commit_below;
      above_valid_reg   <= commit_above;
      art_stab_reg      <= emit_stab_reg;

      // results
      if (start) begin
        frame_reg     <= {NUM_QUBITS{1'b0}};
        flip_reg      <= 1'b0;
        art_below_reg <= {NUM_STABS{1'b0}};
        art_above_reg <= {NUM_STABS{1'b0}};
        internal_reg  <= 1'b0;
      end else begin
        if (peel_marked && peel_root) internal_reg <= 1'b1;
        if (frame_valid_reg) frame_reg[frame_qubit_reg] <= !frame_reg[frame_qubit_reg];
        if (below_valid_reg) art_below_reg[art_stab_reg] <= !art_below_reg[art_stab_reg];
        if (above_valid_reg) art_above_reg[art_stab_reg] <= !art_above_reg[art_stab_reg];
        if (walk_end) begin
          flip_reg <= ^(frame_reg & observable);
          done_reg <= 1'b1;
        end
      end
    end
  end

  assign done           = done_reg;
  assign frame          = frame_reg;
  assign flip           = flip_reg;
  assign art_below      = art_below_reg;
  assign art_above      = art_above_reg;
  assign internal_error = internal_reg;

endmodule
