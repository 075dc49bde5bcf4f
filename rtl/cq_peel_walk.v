// ============================================================================
// cq_peel_walk.v : reverse visit walk and ownership filter
// ============================================================================

module cq_peel_walk #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    start,
    tag,
    visit_count,
    rounds,
    core_first,
    core_last,
    done,
    frame,
    flip,
    art_below,
    art_above,
    internal_error,
    link_rd_en,
    link_rd_addr,
    link_rd_data,
    state_rd_en,
    state_rd_addr,
    state_rd_data,
    toggle_rd_en,
    toggle_rd_addr,
    toggle_rd_data,
    toggle_wr_en,
    toggle_wr_addr,
    toggle_wr_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_geometry.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAG_W = 8;
  localparam integer STATE_W = TAG_W + 2 + DIR_W;
  localparam integer COUNT_W = NODE_ADDR_W + 1;

  input clk;
  input rst_n;
  input start;
  input [TAG_W-1:0] tag;
  input [COUNT_W-1:0] visit_count;
  input [WROUND_W-1:0] rounds;
  input [WROUND_W-1:0] core_first;
  input [WROUND_W-1:0] core_last;
  output done;

  output [NUM_QUBITS-1:0] frame;
  output flip;
  output [NUM_STABS-1:0] art_below;
  output [NUM_STABS-1:0] art_above;
  output internal_error;

  output link_rd_en;
  output [NODE_ADDR_W-1:0] link_rd_addr;
  input [NODE_W-1:0] link_rd_data;

  output state_rd_en;
  output [NODE_ADDR_W-1:0] state_rd_addr;
  input [STATE_W-1:0] state_rd_data;
  output toggle_rd_en;
  output [NODE_ADDR_W-1:0] toggle_rd_addr;
  input toggle_rd_data;
  output toggle_wr_en;
  output [NODE_ADDR_W-1:0] toggle_wr_addr;
  output toggle_wr_data;

  // ==========================================================================
  // Fields
  // ==========================================================================

  localparam integer STATE_MARK = DIR_W;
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
  // Stage 0: read the visit order backwards
  // ==========================================================================

  reg                    active;
  reg  [    COUNT_W-1:0] remaining;
  reg                    order_valid;
  reg                    node_valid;
  reg  [   WROUND_W-1:0] node_round;
  reg  [     STAB_W-1:0] node_stab;
  reg  [NODE_ADDR_W-1:0] node_base;
  reg  [NODE_ADDR_W-1:0] node_addr;
  reg                    peel_valid;
  reg  [   WROUND_W-1:0] peel_round;
  reg  [     STAB_W-1:0] peel_stab;
  reg  [NODE_ADDR_W-1:0] peel_base;
  reg  [NODE_ADDR_W-1:0] peel_addr;

  wire [    COUNT_W-1:0] order_index = remaining - 1'b1;
  wire                   order_issue = active && (remaining != {COUNT_W{1'b0}});

  assign link_rd_en   = order_issue;
  assign link_rd_addr = order_index[NODE_ADDR_W-1:0];

  // ==========================================================================
  // Stage 1: node address; stage 2: state and toggle reads
  // ==========================================================================

  wire [   WROUND_W-1:0] order_round = link_rd_data[NODE_W-1:STAB_W];
  wire [     STAB_W-1:0] order_stab = link_rd_data[STAB_W-1:0];
  wire [NODE_ADDR_W-1:0] order_base = round_base(order_round);

  assign state_rd_en    = node_valid;
  assign state_rd_addr  = node_addr;
  assign toggle_rd_en   = node_valid;
  assign toggle_rd_addr = node_addr;

  // ==========================================================================
  // Stage 3: peel
  // ==========================================================================
  // Toggles of a parent are gathered in an accumulator. The children of one
  // node are contiguous in the visit order, so a parent leaves the
  // accumulator once and its toggle entry is written without a read. The
  // accumulator and the write of the previous cycle are forwarded to the
  // node being peeled.

  reg                    acc_valid;
  reg  [NODE_ADDR_W-1:0] acc_addr;
  reg                    acc_parity;
  reg                    flushed_valid;
  reg  [NODE_ADDR_W-1:0] flushed_addr;

  wire [      TAG_W-1:0] peel_tag = state_rd_data[STATE_W-1:STATE_W-TAG_W];
  wire                   peel_defect = (peel_tag == tag) && state_rd_data[STATE_MARK];
  wire [      DIR_W-1:0] peel_dir = state_rd_data[DIR_W-1:0];
  wire                   acc_hit = peel_valid && acc_valid && (acc_addr == peel_addr);
  wire                   flushed_hit = flushed_valid && (flushed_addr == peel_addr);
  wire                   peel_toggled = acc_hit ? acc_parity : (flushed_hit | toggle_rd_data);
  wire                   peel_marked = peel_valid && (peel_defect ^ peel_toggled);
  wire                   peel_root = (peel_dir == DIR_NONE);
  wire                   peel_emit = peel_marked && !peel_root;
  wire [            7:0] peel_kind = rom_kind[peel_stab];
  wire [   4*STAB_W-1:0] peel_neighbour = rom_neighbour[peel_stab];

  reg                    parent_node;
  reg  [NODE_ADDR_W-1:0] parent_addr;

  always @(*) begin
    parent_node = 1'b0;
    parent_addr = peel_addr;
    case (peel_dir)
      DIR_NW, DIR_NE, DIR_SW, DIR_SE: begin
        parent_node = (peel_kind[2*peel_dir[1:0]+:2] == EDGE_NODE);
        parent_addr = peel_base +
            {{(NODE_ADDR_W - STAB_W) {1'b0}}, peel_neighbour[STAB_W*peel_dir[1:0]+:STAB_W]};
      end
      DIR_PREV: begin
        parent_node = (peel_round != {WROUND_W{1'b0}});
        parent_addr = peel_addr - STABS_STEP;
      end
      DIR_NEXT: begin
        parent_node = ({1'b0, peel_round} + 1'b1 != {1'b0, rounds});
        parent_addr = peel_addr + STABS_STEP;
      end
      default: parent_node = 1'b0;
    endcase
  end

  wire peel_toggle = peel_emit && parent_node;
  wire acc_keep = acc_valid && !acc_hit;
  wire acc_same = acc_keep && (acc_addr == parent_addr);
  wire flush = peel_toggle && !acc_same && acc_keep && acc_parity;

  assign toggle_wr_en   = flush;
  assign toggle_wr_addr = acc_addr;
  assign toggle_wr_data = 1'b1;

  // ==========================================================================
  // Stage 4: ownership filter; stage 5: frame and artificial vectors
  // ==========================================================================

  reg emit_valid;
  reg [WROUND_W-1:0] emit_round;
  reg [STAB_W-1:0] emit_stab;
  reg [DIR_W-1:0] emit_dir;

  wire emit_spatial = !emit_dir[2];
  wire [4*QUBIT_W-1:0] emit_qubits = rom_qubit[emit_stab];
  wire [QUBIT_W-1:0] emit_qubit = emit_qubits[QUBIT_W*emit_dir[1:0]+:QUBIT_W];
  wire [WROUND_W:0] emit_upper = {1'b0, emit_round} + (emit_dir == DIR_NEXT);
  wire                  emit_time_boundary = (emit_upper == {(WROUND_W + 1) {1'b0}}) ||
                                             (emit_upper == {1'b0, rounds});
  wire [WROUND_W:0] core_first_wide = {1'b0, core_first};
  wire [WROUND_W:0] core_above = {1'b0, core_last} + 1'b1;
  wire                  commit_spatial = emit_valid && emit_spatial &&
                                         (emit_round >= core_first) && (emit_round <= core_last);
  wire                  commit_temporal = emit_valid && !emit_spatial && !emit_time_boundary &&
                                          (emit_upper >= core_first_wide) &&
                                          (emit_upper <= core_above);
  wire                  commit_below = commit_temporal && (emit_upper == core_first_wide) &&
                                       (core_first != {WROUND_W{1'b0}});
  wire commit_above = commit_temporal && (emit_upper == core_above);

  reg frame_valid;
  reg [QUBIT_W-1:0] frame_qubit;
  reg below_valid;
  reg above_valid;
  reg [STAB_W-1:0] art_stab;

  reg [NUM_QUBITS-1:0] frame_q;
  reg flip_q;
  reg [NUM_STABS-1:0] art_below_q;
  reg [NUM_STABS-1:0] art_above_q;
  reg internal_q;
  reg done_q;

  wire                  drained = !order_valid && !node_valid && !peel_valid && !emit_valid &&
                                  !frame_valid && !below_valid && !above_valid;

  // ==========================================================================
  // Registers
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      active        <= 1'b0;
      remaining     <= {COUNT_W{1'b0}};
      order_valid   <= 1'b0;
      node_valid    <= 1'b0;
      node_round    <= {WROUND_W{1'b0}};
      node_stab     <= {STAB_W{1'b0}};
      node_base     <= {NODE_ADDR_W{1'b0}};
      node_addr     <= {NODE_ADDR_W{1'b0}};
      peel_valid    <= 1'b0;
      peel_round    <= {WROUND_W{1'b0}};
      peel_stab     <= {STAB_W{1'b0}};
      peel_base     <= {NODE_ADDR_W{1'b0}};
      peel_addr     <= {NODE_ADDR_W{1'b0}};
      acc_valid     <= 1'b0;
      acc_addr      <= {NODE_ADDR_W{1'b0}};
      acc_parity    <= 1'b0;
      flushed_valid <= 1'b0;
      flushed_addr  <= {NODE_ADDR_W{1'b0}};
      emit_valid    <= 1'b0;
      emit_round    <= {WROUND_W{1'b0}};
      emit_stab     <= {STAB_W{1'b0}};
      emit_dir      <= DIR_NONE;
      frame_valid   <= 1'b0;
      frame_qubit   <= {QUBIT_W{1'b0}};
      below_valid   <= 1'b0;
      above_valid   <= 1'b0;
      art_stab      <= {STAB_W{1'b0}};
      frame_q       <= {NUM_QUBITS{1'b0}};
      flip_q        <= 1'b0;
      art_below_q   <= {NUM_STABS{1'b0}};
      art_above_q   <= {NUM_STABS{1'b0}};
      internal_q    <= 1'b0;
      done_q        <= 1'b0;
    end else begin
      done_q <= 1'b0;

      // order
      if (start) begin
        active      <= 1'b1;
        remaining   <= visit_count;
        frame_q     <= {NUM_QUBITS{1'b0}};
        flip_q      <= 1'b0;
        art_below_q <= {NUM_STABS{1'b0}};
        art_above_q <= {NUM_STABS{1'b0}};
        internal_q  <= 1'b0;
        acc_valid   <= 1'b0;
      end else if (order_issue) begin
        remaining <= order_index;
      end
      order_valid <= order_issue;

      // node address
      node_valid  <= order_valid;
      node_round  <= order_round;
      node_stab   <= order_stab;
      node_base   <= order_base;
      node_addr   <= order_base + {{(NODE_ADDR_W - STAB_W) {1'b0}}, order_stab};

      // state read
      peel_valid  <= node_valid;
      peel_round  <= node_round;
      peel_stab   <= node_stab;
      peel_base   <= node_base;
      peel_addr   <= node_addr;

      // peel
      if (peel_marked && peel_root) internal_q <= 1'b1;
      if (peel_toggle) begin
        if (acc_same) begin
          acc_parity <= !acc_parity;
        end else begin
          acc_valid  <= 1'b1;
          acc_addr   <= parent_addr;
          acc_parity <= 1'b1;
        end
      end else if (acc_hit) begin
        acc_valid <= 1'b0;
      end
      flushed_valid <= flush;
      flushed_addr  <= acc_addr;
      emit_valid    <= peel_emit;
      emit_round    <= peel_round;
      emit_stab     <= peel_stab;
      emit_dir      <= peel_dir;

      // filter
      frame_valid   <= commit_spatial;
      frame_qubit   <= emit_qubit;
      below_valid   <= commit_below;
      above_valid   <= commit_above;
      art_stab      <= emit_stab;

      // results
      if (frame_valid) frame_q[frame_qubit] <= !frame_q[frame_qubit];
      if (below_valid) art_below_q[art_stab] <= !art_below_q[art_stab];
      if (above_valid) art_above_q[art_stab] <= !art_above_q[art_stab];

      if (active && !start && !order_issue && drained) begin
        active <= 1'b0;
        flip_q <= ^(frame_q & observable);
        done_q <= 1'b1;
      end
    end
  end

  assign done           = done_q;
  assign frame          = frame_q;
  assign flip           = flip_q;
  assign art_below      = art_below_q;
  assign art_above      = art_above_q;
  assign internal_error = internal_q;

endmodule
