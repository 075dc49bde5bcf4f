// ============================================================================
// cq_peel_walk.v : reverse visit walk and ownership filter
// ============================================================================

module cq_peel_walk #(
    parameter integer D = 17,
    parameter integer CHECK_TYPE = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS = 8,
    // port widths, the same as those of cq_defs.vh
    parameter integer TAG_W = 8,
    parameter integer DIR_BITS = 3,
    parameter integer ROUND_BITS = $clog2(3 * D + 1),
    parameter integer NODE_BITS = ROUND_BITS + $clog2((D * D - 1) / 2),
    parameter integer ADDR_BITS = $clog2(3 * D * ((D * D - 1) / 2)),
    parameter integer STABS = (D * D - 1) / 2,
    parameter integer QUBITS = D * D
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
    output [    QUBITS-1:0] frame,
    output                  flip,
    output [     STABS-1:0] art_below,
    output [     STABS-1:0] art_above,
    output                  internal_error,
    output                  link_rd_en,
    output [ ADDR_BITS-1:0] link_rd_addr,
    input  [ NODE_BITS-1:0] link_rd_data,
    output                  state_rd_en,
    output [ ADDR_BITS-1:0] state_rd_addr,
    input  [  DIR_BITS-1:0] state_rd_dir,
    output                  toggle_rd_en,
    output [ ADDR_BITS-1:0] toggle_rd_addr,
    input  [       TAG_W:0] toggle_rd_data,
    output                  toggle_wr_en,
    output [ ADDR_BITS-1:0] toggle_wr_addr,
    output [       TAG_W:0] toggle_wr_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_geometry.vh"
  `include "cq_flat_addr.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Fields
  // ==========================================================================

  localparam integer COUNT_W = NODE_ADDR_W + 1;
  localparam [1:0] RMW_IDLE = 2'd0;
  localparam [1:0] RMW_READ = 2'd1;
  localparam [1:0] RMW_WRITE = 2'd2;
  localparam integer ORDER_DEPTH = 4;
  localparam integer ORDER_PTR_W = 2;

  localparam [ORDER_PTR_W:0] ORDER_FULL = ORDER_DEPTH[ORDER_PTR_W:0];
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
  reg [1:0] rmw_phase_reg;
  reg [NODE_ADDR_W-1:0] rmw_addr_reg;
  reg queued_valid_reg;
  reg [NODE_ADDR_W-1:0] queued_addr_reg;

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
  wire [NODE_ADDR_W-1:0] link_base = flat_addr({link_round, {STAB_W{1'b0}}});

  // ==========================================================================
  // State and toggle reads
  // ==========================================================================
  // A toggle update owns the toggle port for its read and its write, so
  // both reads of the next node wait for them.

  wire rmw_idle = (rmw_phase_reg == RMW_IDLE) && !queued_valid_reg;
  wire read_go = (order_count_reg != 0) && rmw_idle;

  assign state_rd_en = read_go;
  assign state_rd_addr = order_addr_reg[order_rd_ptr_reg];
  assign toggle_rd_en = read_go || (rmw_phase_reg == RMW_READ);
  assign toggle_rd_addr = (rmw_phase_reg == RMW_READ) ? rmw_addr_reg :
                          order_addr_reg[order_rd_ptr_reg];

  // ==========================================================================
  // Peel
  // ==========================================================================
  // A toggle entry holds the defect mark of its node, written during the
  // search, XOR the parities of its marked children. The children of a node
  // are contiguous in the visit order, so their toggles are gathered in an
  // accumulator and an odd parity leaves it as one read-modify-write of the
  // parent's entry. The accumulator and the update whose read is in flight
  // are forwarded to the node being peeled, because its own read did not
  // see them.

  wire [TAG_W-1:0] toggle_tag = toggle_rd_data[TAG_W:1];
  wire peel_stored = (toggle_tag == tag) && toggle_rd_data[0];
  wire [DIR_W-1:0] peel_dir = state_rd_dir;
  wire acc_hit = peel_valid_reg && acc_valid_reg && (acc_addr_reg == peel_addr_reg);
  wire rmw_hit = (rmw_phase_reg == RMW_READ) && (rmw_addr_reg == peel_addr_reg);
  wire peel_toggled = (acc_hit && acc_parity_reg) ^ rmw_hit;
  wire peel_marked = peel_valid_reg && (peel_stored ^ peel_toggled);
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

  // parent update, read in one cycle and written in the next
  wire rmw_current = (toggle_tag == tag) && toggle_rd_data[0];

  assign toggle_wr_en   = (rmw_phase_reg == RMW_WRITE);
  assign toggle_wr_addr = rmw_addr_reg;
  assign toggle_wr_data = {tag, !rmw_current};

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
                 rmw_idle;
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
      acc_valid_reg    <= 1'b0;
      acc_addr_reg     <= {NODE_ADDR_W{1'b0}};
      acc_parity_reg   <= 1'b0;
      rmw_phase_reg    <= RMW_IDLE;
      rmw_addr_reg     <= {NODE_ADDR_W{1'b0}};
      queued_valid_reg <= 1'b0;
      queued_addr_reg  <= {NODE_ADDR_W{1'b0}};
      emit_valid_reg   <= 1'b0;
      emit_round_reg   <= {WROUND_W{1'b0}};
      emit_stab_reg    <= {STAB_W{1'b0}};
      emit_dir_reg     <= DIR_NONE;
      frame_valid_reg  <= 1'b0;
      frame_qubit_reg  <= {QUBIT_W{1'b0}};
      below_valid_reg  <= 1'b0;
      above_valid_reg  <= 1'b0;
      art_stab_reg     <= {STAB_W{1'b0}};
      frame_reg        <= {NUM_QUBITS{1'b0}};
      flip_reg         <= 1'b0;
      art_below_reg    <= {NUM_STABS{1'b0}};
      art_above_reg    <= {NUM_STABS{1'b0}};
      internal_reg     <= 1'b0;
      done_reg         <= 1'b0;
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
      case (rmw_phase_reg)
        RMW_READ: rmw_phase_reg <= RMW_WRITE;
        RMW_WRITE: begin
          if (queued_valid_reg) begin
            rmw_phase_reg    <= RMW_READ;
            rmw_addr_reg     <= queued_addr_reg;
            queued_valid_reg <= 1'b0;
          end else begin
            rmw_phase_reg <= RMW_IDLE;
          end
        end
        default: begin
          if (flush) begin
            rmw_phase_reg <= RMW_READ;
            rmw_addr_reg  <= acc_addr_reg;
          end
        end
      endcase
      if (flush && (rmw_phase_reg != RMW_IDLE)) begin
        queued_valid_reg <= 1'b1;
        queued_addr_reg  <= acc_addr_reg;
      end
      emit_valid_reg  <= peel_emit;
      emit_round_reg  <= peel_round_reg;
      emit_stab_reg   <= peel_stab_reg;
      emit_dir_reg    <= peel_dir;

      // filter
      frame_valid_reg <= commit_spatial;
      frame_qubit_reg <= emit_qubit;
      below_valid_reg <= commit_below;
      above_valid_reg <= commit_above;
      art_stab_reg    <= emit_stab_reg;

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
