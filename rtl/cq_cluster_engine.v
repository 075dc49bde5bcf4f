// ============================================================================
// cq_cluster_engine.v : union-find window engine slice
// ============================================================================

module cq_cluster_engine #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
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
    res_valid,
    res_ready,
    res_seq,
    res_index,
    res_type,
    res_last,
    res_frame,
    res_flip,
    res_reason,
    art_valid,
    art_ready,
    art_seq,
    art_invalid,
    art_below,
    art_above,
    busy,
    overflow_event,
    internal_event
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // descriptor
  input desc_valid;
  output desc_ready;
  input desc_type;
  input [SEQ_W-1:0] desc_seq;
  input [SEGIDX_W-1:0] desc_index;
  input [WROUND_W-1:0] desc_rounds;
  input desc_open_below;
  input desc_open_above;
  input [WROUND_W-1:0] desc_core_first;
  input [WROUND_W-1:0] desc_core_last;
  input [WEIGHT_W-1:0] desc_ws;
  input [WEIGHT_W-1:0] desc_wt;
  input desc_last;
  input [REASON_W-1:0] desc_reason;

  // defect stream
  input def_valid;
  output def_ready;
  input [WROUND_W-1:0] def_round;
  input [STAB_W-1:0] def_stab;
  input def_end;

  // result
  output res_valid;
  input res_ready;
  output [SEQ_W-1:0] res_seq;
  output [SEGIDX_W-1:0] res_index;
  output res_type;
  output res_last;
  output [NUM_QUBITS-1:0] res_frame;
  output res_flip;
  output [REASON_W-1:0] res_reason;

  // artificial defects
  output art_valid;
  input art_ready;
  output [SEQ_W-1:0] art_seq;
  output art_invalid;
  output [NUM_STABS-1:0] art_below;
  output [NUM_STABS-1:0] art_above;

  // status
  output busy;
  output overflow_event;
  output internal_event;

  // --------------------------------------------------------------------------
  // Counters and lists
  // --------------------------------------------------------------------------
  localparam integer LIST_IDX_W = DEFECT_W + 1;
  localparam integer LIST_ADDR_W = DEFECT_W + 2;
  localparam integer FCOUNT_W = NODE_ADDR_W + 1;

  // Slices of the tag scrub, one per window, at most 254 of them
  localparam integer SCRUB_LEN = (NUM_NODES + 253) / 254;
  localparam integer SCRUB_SLICES = (NUM_NODES + SCRUB_LEN - 1) / SCRUB_LEN;
  localparam integer SCRUB_SPAN = SCRUB_LEN * SCRUB_SLICES;
  localparam integer SCRUB_W = $clog2(SCRUB_SPAN + 1);
  localparam integer SCRUB_CNT_W = $clog2(SCRUB_LEN + 1);

  localparam integer LAST_NODE = NUM_NODES - 1;
  localparam integer SCRUB_LAST_ADDR = SCRUB_SPAN - 1;
  localparam integer SCRUB_LAST_STEP = SCRUB_LEN - 1;
  localparam [NODE_ADDR_W-1:0] LAST_NODE_ADDR = LAST_NODE[NODE_ADDR_W-1:0];
  localparam [SCRUB_W-1:0] SCRUB_END = SCRUB_LAST_ADDR[SCRUB_W-1:0];
  localparam [SCRUB_W-1:0] SCRUB_NODES = NUM_NODES[SCRUB_W-1:0];
  localparam [SCRUB_CNT_W-1:0] SCRUB_LAST = SCRUB_LAST_STEP[SCRUB_CNT_W-1:0];
  localparam [DCOUNT_W-1:0] DEFECT_LIMIT = MAX_DEFECTS[DCOUNT_W-1:0];
  localparam [NODE_ADDR_W-1:0] STABS_PER_ROUND = NUM_STABS[NODE_ADDR_W-1:0];

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam [4:0] ST_INIT = 5'd0;
  localparam [4:0] ST_IDLE = 5'd1;
  localparam [4:0] ST_SKIP = 5'd2;
  localparam [4:0] ST_SCRUB = 5'd3;
  localparam [4:0] ST_LOAD = 5'd4;
  localparam [4:0] ST_LIST = 5'd5;
  localparam [4:0] ST_HEAD = 5'd6;
  localparam [4:0] ST_CHECK = 5'd7;
  localparam [4:0] ST_WALK = 5'd8;
  localparam [4:0] ST_DRAIN = 5'd9;
  localparam [4:0] ST_FNEXT = 5'd10;
  localparam [4:0] ST_FENTRY = 5'd11;
  localparam [4:0] ST_FDIR = 5'd12;
  localparam [4:0] ST_FROOT_A = 5'd13;
  localparam [4:0] ST_FMEET = 5'd14;
  localparam [4:0] ST_FROOT_B = 5'd15;
  localparam [4:0] ST_FUNION = 5'd16;
  localparam [4:0] ST_FLOSER = 5'd17;
  localparam [4:0] ST_PEEL = 5'd18;
  localparam [4:0] ST_PWAIT = 5'd19;
  localparam [4:0] ST_RESULT = 5'd20;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function [NODE_ADDR_W-1:0] node_addr;
    input [NODE_W-1:0] node;
    reg [NODE_ADDR_W-1:0] round;
    reg [NODE_ADDR_W-1:0] stab;
    begin
      round     = {{(NODE_ADDR_W - WROUND_W) {1'b0}}, node[NODE_W-1:STAB_W]};
      stab      = {{(NODE_ADDR_W - STAB_W) {1'b0}}, node[STAB_W-1:0]};
      node_addr = round * STABS_PER_ROUND + stab;
    end
  endfunction


  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg [4:0] state;
  reg [TAG_W-1:0] cur_tag;
  reg [NODE_ADDR_W-1:0] init_addr;
  reg [SCRUB_W-1:0] scrub_addr;
  reg [SCRUB_CNT_W-1:0] scrub_count;

  reg win_type;
  reg [SEQ_W-1:0] win_seq;
  reg [SEGIDX_W-1:0] win_index;
  reg [WROUND_W-1:0] win_rounds;
  reg win_open_below;
  reg win_open_above;
  reg [WROUND_W-1:0] win_core_first;
  reg [WROUND_W-1:0] win_core_last;
  reg [WEIGHT_W-1:0] win_ws;
  reg [WEIGHT_W-1:0] win_wt;
  reg win_last;
  reg [REASON_W-1:0] win_reason;
  reg win_overflow;
  reg win_internal;
  reg res_pending;
  reg art_pending;
  reg overflow_pulse;
  reg internal_pulse;

  reg [DCOUNT_W-1:0] def_count;

  reg list_phase;
  reg [LIST_IDX_W-1:0] list_idx;
  reg [LIST_IDX_W-1:0] list_len;
  reg [LIST_IDX_W-1:0] next_len;
  reg scanned_any;
  reg list_ahead;
  reg header_ahead;
  reg header_due;
  reg [DEFECT_W-1:0] cl_root;
  reg scan_valid;
  reg [DEFECT_W-1:0] scan_root;
  reg pend_valid;
  reg [DEFECT_W-1:0] pend_root;
  reg [CL_W-1:0] pend_entry;
  reg walk_first;
  reg kept_any;
  reg [NODE_W-1:0] kept_head;
  reg [NODE_W-1:0] kept_last;
  reg [FCOUNT_W-1:0] fu_len;
  reg [FCOUNT_W-1:0] fu_idx;

  reg [NODE_W-1:0] fu_node;
  reg [NUM_DIRS-1:0] fu_mask;
  reg [DIR_W-1:0] fu_dir;
  reg fu_bnd;
  reg [NODE_W-1:0] fu_other;
  reg [DEFECT_W-1:0] walk_cur;
  reg [DEFECT_W-1:0] fu_hint;
  reg [DEFECT_W-1:0] ptr_m;
  reg [DEFECT_W-1:0] root_a;
  reg [DEFECT_W-1:0] root_b;
  reg [CL_W-1:0] entry_a;
  reg [CL_W-1:0] entry_b;

  // --------------------------------------------------------------------------
  // Table ports
  // --------------------------------------------------------------------------
  reg node_en;
  reg node_we;
  reg [NODE_ADDR_W-1:0] node_addr_sel;
  reg [NODE_ENTRY_W-1:0] node_wdata;
  wire [NODE_ENTRY_W-1:0] node_rdata;

  reg cl_en;
  reg cl_we;
  reg [DEFECT_W-1:0] cl_addr;
  reg [CL_W-1:0] cl_wdata;
  wire [CL_W-1:0] cl_rdata;

  reg link_re;
  reg [NODE_ADDR_W-1:0] link_raddr;
  wire [NODE_W-1:0] link_rdata;
  reg link_we;
  reg [NODE_ADDR_W-1:0] link_waddr;
  reg [NODE_W-1:0] link_wdata;

  reg fl_en;
  reg fl_we;
  reg [NODE_ADDR_W-1:0] fl_addr;
  reg [FUSION_W-1:0] fl_wdata;
  wire [FUSION_W-1:0] fl_rdata;

  reg ol_re;
  reg [LIST_ADDR_W-1:0] ol_raddr;
  wire [DEFECT_W-1:0] ol_rdata;
  reg ol_we;
  reg [LIST_ADDR_W-1:0] ol_waddr;
  reg [DEFECT_W-1:0] ol_wdata;

  reg edge_clear;
  reg [NODE_ADDR_W-1:0] edge_clear_addr;
  reg edge_req;
  reg edge_grow;
  reg [NODE_W-1:0] edge_node;
  /* verilator lint_off UNUSEDSIGNAL */
  wire edge_rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire edge_rsp_grow;
  wire [NODE_W-1:0] edge_rsp_node;
  wire [NUM_DIRS-1:0] edge_rsp_full;
  wire [NUM_DIRS-1:0] edge_rsp_new;
  wire edge_rsp_open;

  cq_engine_tables #(
      .D          (D),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_tables (
      .clk       (clk),
      .node_en   (node_en),
      .node_we   (node_we),
      .node_addr (node_addr_sel),
      .node_wdata(node_wdata),
      .node_rdata(node_rdata),
      .cl_en     (cl_en),
      .cl_we     (cl_we),
      .cl_addr   (cl_addr),
      .cl_wdata  (cl_wdata),
      .cl_rdata  (cl_rdata),
      .link_re   (link_re),
      .link_raddr(link_raddr),
      .link_rdata(link_rdata),
      .link_we   (link_we),
      .link_waddr(link_waddr),
      .link_wdata(link_wdata),
      .fl_en     (fl_en),
      .fl_we     (fl_we),
      .fl_addr   (fl_addr),
      .fl_wdata  (fl_wdata),
      .fl_rdata  (fl_rdata),
      .ol_re     (ol_re),
      .ol_raddr  (ol_raddr),
      .ol_rdata  (ol_rdata),
      .ol_we     (ol_we),
      .ol_waddr  (ol_waddr),
      .ol_wdata  (ol_wdata)
  );

  cq_edge_support #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_edge_support (
      .clk        (clk),
      .rst_n      (rst_n),
      .cur_tag    (cur_tag),
      .rounds     (win_rounds),
      .open_below (win_open_below),
      .open_above (win_open_above),
      .weight_s   (win_ws),
      .weight_t   (win_wt),
      .clear_valid(edge_clear),
      .clear_addr (edge_clear_addr),
      .req_valid  (edge_req),
      .req_grow   (edge_grow),
      .req_node   (edge_node),
      .rsp_valid  (edge_rsp_valid),
      .rsp_grow   (edge_rsp_grow),
      .rsp_node   (edge_rsp_node),
      .rsp_full   (edge_rsp_full),
      .rsp_new    (edge_rsp_new),
      .rsp_open   (edge_rsp_open)
  );

  // --------------------------------------------------------------------------
  // Peeler
  // --------------------------------------------------------------------------
  reg peel_start;
  wire peel_busy;
  wire peel_done;
  wire [NUM_QUBITS-1:0] peel_frame;
  wire peel_flip;
  wire [NUM_STABS-1:0] peel_art_below;
  wire [NUM_STABS-1:0] peel_art_above;
  wire peel_internal_error;
  wire peel_cl_rd_en;
  wire [DEFECT_W-1:0] peel_cl_rd_addr;
  wire peel_edge_rd_en;
  wire [NODE_W-1:0] peel_edge_rd_node;
  wire peel_link_wr_en;
  wire [NODE_ADDR_W-1:0] peel_link_wr_addr;
  wire [NODE_W-1:0] peel_link_wr_data;
  wire peel_link_rd_en;
  wire [NODE_ADDR_W-1:0] peel_link_rd_addr;

  cq_peeler #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_peeler (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (peel_start),
      .win_type      (win_type),
      .rounds        (win_rounds),
      .open_below    (win_open_below),
      .open_above    (win_open_above),
      .core_first    (win_core_first),
      .core_last     (win_core_last),
      .num_defects   (def_count),
      .busy          (peel_busy),
      .done          (peel_done),
      .frame         (peel_frame),
      .flip          (peel_flip),
      .art_below     (peel_art_below),
      .art_above     (peel_art_above),
      .internal_error(peel_internal_error),
      .cl_rd_en      (peel_cl_rd_en),
      .cl_rd_addr    (peel_cl_rd_addr),
      .cl_rd_node    (cl_rdata[CL_NODE+:NODE_W]),
      .cl_rd_parent  (cl_rdata[CL_PARENT+:DEFECT_W]),
      .cl_rd_boundary(cl_rdata[CL_BOUNDARY]),
      .cl_rd_bedge   (cl_rdata[CL_BEDGE+:BEDGE_W]),
      .edge_rd_en    (peel_edge_rd_en),
      .edge_rd_node  (peel_edge_rd_node),
      .edge_rd_full  (edge_rsp_full),
      .link_wr_en    (peel_link_wr_en),
      .link_wr_addr  (peel_link_wr_addr),
      .link_wr_data  (peel_link_wr_data),
      .link_rd_en    (peel_link_rd_en),
      .link_rd_addr  (peel_link_rd_addr),
      .link_rd_data  (link_rdata)
  );

  // --------------------------------------------------------------------------
  // Field views
  // --------------------------------------------------------------------------
  wire [NODE_W-1:0] def_node = {def_round, def_stab};
  wire [DEFECT_W-1:0] def_idx = def_count[DEFECT_W-1:0];
  wire load_full = (def_count == DEFECT_LIMIT);
  wire [TAG_W-1:0] next_tag = (cur_tag == TAG_LAST) ? 8'd1 : cur_tag + 8'd1;

  wire [TAG_W-1:0] node_rtag = node_rdata[DEFECT_W+:TAG_W];
  wire [DEFECT_W-1:0] node_rptr = node_rdata[DEFECT_W-1:0];

  wire [DEFECT_W-1:0] cl_rparent = cl_rdata[CL_PARENT+:DEFECT_W];
  wire [1:0] cl_rseen = cl_rdata[CL_SEEN+:2];
  wire cl_rodd = cl_rdata[CL_PARITY] && !cl_rdata[CL_BOUNDARY];
  // A root is scanned once per round. One seen bit per round parity is set
  // by the scan and both are cleared by a union, so no clearing pass is run.
  wire scan_again = scan_valid && (cl_root == scan_root);
  wire scan_take = (cl_rparent == cl_root) && cl_rodd && !cl_rseen[list_phase] && !scan_again;

  wire [NODE_W-1:0] a_head = entry_a[CL_HEAD+:NODE_W];
  wire [NODE_W-1:0] a_tail = entry_a[CL_TAIL+:NODE_W];
  wire a_live = entry_a[CL_LIVE];

  // --------------------------------------------------------------------------
  // Frontier walk
  // --------------------------------------------------------------------------
  wire [NODE_W-1:0] walk_node = walk_first ? a_head : link_rdata;
  wire walk_last = (walk_node == a_tail);
  wire walk_ahead = walk_first ? list_ahead : header_ahead;
  wire check_read = !scan_take && list_ahead;
  wire [1:0] seen_mark = list_phase ? 2'b10 : 2'b01;
  wire keep_node = edge_rsp_grow && edge_rsp_open;
  wire kept_any_next = kept_any || keep_node;
  wire [NODE_W-1:0] kept_head_next = (keep_node && !kept_any) ? edge_rsp_node : kept_head;
  wire [NODE_W-1:0] kept_last_next = keep_node ? edge_rsp_node : kept_last;

  wire [CL_W-1:0] entry_scanned = {
    seen_mark, kept_any_next, kept_last_next, kept_head_next, entry_a[CL_HEAD-1:0]
  };

  wire [CL_W-1:0] entry_loaded = pack_entry(
      def_node,
      def_idx,
      {
        {(DCOUNT_W - 1) {1'b0}}, 1'b1
      },
      1'b1,
      1'b0,
      {BEDGE_W{1'b1}},
      def_node,
      def_node,
      1'b1,
      2'b00
  );

  // --------------------------------------------------------------------------
  // Fusion decode and cluster updates
  // --------------------------------------------------------------------------
  wire [NODE_W-1:0] src_node;
  wire [NUM_DIRS-1:0] src_mask;
  wire [DEFECT_W-1:0] src_hint;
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
      .fresh        (state == ST_FENTRY),
      .fusion_entry (fl_rdata),
      .fu_node      (fu_node),
      .fu_mask      (fu_mask),
      .fu_hint      (fu_hint),
      .fu_dir       (fu_dir),
      .fu_other     (fu_other),
      .rounds       (win_rounds),
      .root_entry   (cl_rdata),
      .entry_a      (entry_a),
      .entry_b      (entry_b),
      .root_a       (root_a),
      .root_b       (root_b),
      .src_node     (src_node),
      .src_mask     (src_mask),
      .src_hint     (src_hint),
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
  // Table access per state
  // --------------------------------------------------------------------------
  wire scrub_hit = (scrub_addr < SCRUB_NODES);
  wire peel_phase = (state == ST_PEEL) || (state == ST_PWAIT);
  wire root_found = (cl_rparent == walk_cur);

  // Each edge ends in one of these cases, after which the next direction
  // or the next fusion entry follows without an idle cycle.
  wire fu_edge_done = ((state == ST_FROOT_A) && root_found && fu_bnd)
      || ((state == ST_FMEET) && (node_rtag != cur_tag))
      || ((state == ST_FUNION) && (root_a == root_b))
      || (state == ST_FLOSER);
  wire fu_advance = (state == ST_FNEXT) || (fu_edge_done && (fu_mask == {NUM_DIRS{1'b0}}));

  always @(*) begin
    node_en         = 1'b0;
    node_we         = 1'b0;
    node_addr_sel   = node_addr(fu_node);
    node_wdata      = {cur_tag, root_a};
    cl_en           = 1'b0;
    cl_we           = 1'b0;
    cl_addr         = walk_cur;
    cl_wdata        = entry_bounded;
    link_re         = 1'b0;
    link_raddr      = node_addr(walk_node);
    link_we         = 1'b0;
    link_waddr      = node_addr(kept_last);
    link_wdata      = edge_rsp_node;
    fl_en           = 1'b0;
    fl_we           = 1'b0;
    fl_addr         = fu_idx[NODE_ADDR_W-1:0];
    fl_wdata        = {edge_rsp_node, edge_rsp_new, scan_root};
    ol_re           = 1'b0;
    ol_raddr        = {list_phase, list_idx};
    ol_we           = 1'b0;
    ol_waddr        = {~list_phase, next_len};
    ol_wdata        = cl_root;
    edge_clear      = 1'b0;
    edge_clear_addr = init_addr;
    edge_req        = 1'b0;
    edge_grow       = 1'b0;
    edge_node       = walk_node;

    // frontier updates trail the walk by one cycle
    if (edge_rsp_grow) begin
      if (edge_rsp_new != {NUM_DIRS{1'b0}}) begin
        fl_en   = 1'b1;
        fl_we   = 1'b1;
        fl_addr = fu_len[NODE_ADDR_W-1:0];
      end
      if (edge_rsp_open && kept_any) link_we = 1'b1;
    end

    if (fu_advance) fl_en = (fu_idx != fu_len);

    case (state)
      ST_INIT: begin
        node_en       = 1'b1;
        node_we       = 1'b1;
        node_addr_sel = init_addr;
        node_wdata    = {NODE_ENTRY_W{1'b0}};
        edge_clear    = 1'b1;
      end

      // The slice is cleared without a read, because no entry can carry the
      // new tag before its first write.
      ST_SCRUB: begin
        node_en         = scrub_hit;
        node_we         = 1'b1;
        node_addr_sel   = scrub_addr[NODE_ADDR_W-1:0];
        node_wdata      = {NODE_ENTRY_W{1'b0}};
        edge_clear      = scrub_hit;
        edge_clear_addr = scrub_addr[NODE_ADDR_W-1:0];
      end

      ST_LOAD: begin
        if (def_valid && !def_end && !load_full) begin
          node_en       = 1'b1;
          node_we       = 1'b1;
          node_addr_sel = node_addr(def_node);
          node_wdata    = {cur_tag, def_idx};
          cl_en         = 1'b1;
          cl_we         = 1'b1;
          cl_addr       = def_idx;
          cl_wdata      = entry_loaded;
          ol_we         = 1'b1;
          ol_waddr      = {2'b00, def_idx};
          ol_wdata      = def_idx;
        end
      end

      ST_LIST: begin
        ol_re = (list_idx != list_len);
      end

      ST_HEAD: begin
        ol_re   = (list_idx != list_len);
        cl_en   = 1'b1;
        cl_addr = ol_rdata;
      end

      // A skipped entry costs one cycle, the next one being read ahead. The
      // header of the cluster walked last is written here when the table is
      // free, and otherwise held until a cycle that does not read it.
      ST_CHECK: begin
        ol_we = scan_take;
        if (check_read) begin
          ol_re   = (list_idx != list_len);
          cl_en   = 1'b1;
          cl_addr = ol_rdata;
        end else if (header_due || pend_valid) begin
          cl_en    = 1'b1;
          cl_we    = 1'b1;
          cl_addr  = header_due ? scan_root : pend_root;
          cl_wdata = header_due ? entry_scanned : pend_entry;
        end
      end

      // the next header is read while the cluster table is idle
      ST_WALK: begin
        link_re   = 1'b1;
        edge_req  = 1'b1;
        edge_grow = 1'b1;
        cl_en     = walk_first && list_ahead;
        cl_addr   = ol_rdata;
        ol_re     = walk_last && walk_ahead && (list_idx != list_len);
      end

      ST_DRAIN: begin
        cl_en    = 1'b1;
        cl_we    = 1'b1;
        cl_addr  = scan_root;
        cl_wdata = entry_scanned;
      end

      ST_FENTRY, ST_FDIR: begin
        cl_en   = 1'b1;
        cl_addr = src_hint;
      end

      ST_FROOT_A: begin
        cl_en         = !root_found || fu_bnd;
        cl_we         = root_found;
        cl_addr       = root_found ? walk_cur : cl_rparent;
        node_en       = root_found && !fu_bnd;
        node_addr_sel = node_addr(fu_other);
      end

      ST_FROOT_B: begin
        cl_en   = !root_found;
        cl_addr = cl_rparent;
      end

      ST_FMEET: begin
        node_addr_sel = node_addr(fu_other);
        if (node_rtag != cur_tag) begin
          node_en    = 1'b1;
          node_we    = 1'b1;
          link_we    = a_live;
          link_waddr = node_addr(a_tail);
          link_wdata = fu_other;
          cl_en      = 1'b1;
          cl_we      = 1'b1;
          cl_addr    = root_a;
          cl_wdata   = entry_joined;
        end else begin
          cl_en   = 1'b1;
          cl_addr = node_rptr;
        end
      end

      ST_FUNION: begin
        node_en       = (ptr_m != root_b);
        node_we       = 1'b1;
        node_addr_sel = node_addr(fu_other);
        node_wdata    = {cur_tag, root_b};
        if (root_a != root_b) begin
          cl_en      = 1'b1;
          cl_we      = 1'b1;
          cl_addr    = winner;
          cl_wdata   = entry_merged;
          link_we    = merge_link;
          link_waddr = node_addr(merge_tail);
          link_wdata = merge_head;
          ol_we      = 1'b1;
          ol_wdata   = winner;
        end
      end

      ST_FLOSER: begin
        cl_en    = 1'b1;
        cl_we    = 1'b1;
        cl_addr  = loser;
        cl_wdata = entry_lost;
      end

      default: begin
        if (peel_phase) begin
          cl_en      = peel_cl_rd_en;
          cl_addr    = peel_cl_rd_addr;
          edge_req   = peel_edge_rd_en;
          edge_node  = peel_edge_rd_node;
          link_re    = peel_link_rd_en;
          link_raddr = peel_link_rd_addr;
          link_we    = peel_link_wr_en;
          link_waddr = peel_link_wr_addr;
          link_wdata = peel_link_wr_data;
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  wire desc_fire = desc_valid && desc_ready;
  wire def_fire = def_valid && def_ready;
  wire res_fire = res_valid && res_ready;
  wire art_fire = art_valid && art_ready;
  wire res_left = res_pending && !res_fire;
  wire art_left = art_pending && !art_fire;

  always @(posedge clk) begin
    if (!rst_n) begin
      state          <= ST_INIT;
      cur_tag        <= TAG_LAST;
      init_addr      <= {NODE_ADDR_W{1'b0}};
      scrub_addr     <= {SCRUB_W{1'b0}};
      scrub_count    <= {SCRUB_CNT_W{1'b0}};
      win_overflow   <= 1'b0;
      win_internal   <= 1'b0;
      res_pending    <= 1'b0;
      art_pending    <= 1'b0;
      overflow_pulse <= 1'b0;
      internal_pulse <= 1'b0;
      def_count      <= {DCOUNT_W{1'b0}};
      list_phase     <= 1'b0;
      list_idx       <= {LIST_IDX_W{1'b0}};
      list_len       <= {LIST_IDX_W{1'b0}};
      next_len       <= {LIST_IDX_W{1'b0}};
      scanned_any    <= 1'b0;
      list_ahead     <= 1'b0;
      header_ahead   <= 1'b0;
      header_due     <= 1'b0;
      scan_valid     <= 1'b0;
      pend_valid     <= 1'b0;
      walk_first     <= 1'b0;
      kept_any       <= 1'b0;
      fu_len         <= {FCOUNT_W{1'b0}};
      fu_idx         <= {FCOUNT_W{1'b0}};
      fu_mask        <= {NUM_DIRS{1'b0}};
      peel_start     <= 1'b0;
    end else begin
      overflow_pulse <= 1'b0;
      internal_pulse <= 1'b0;
      peel_start     <= 1'b0;

      if (edge_rsp_grow) begin
        if (edge_rsp_new != {NUM_DIRS{1'b0}}) fu_len <= fu_len + 1'b1;
        if (edge_rsp_open) begin
          if (!kept_any) kept_head <= edge_rsp_node;
          kept_last <= edge_rsp_node;
          kept_any  <= 1'b1;
        end
      end

      case (state)
        ST_INIT: begin
          init_addr <= init_addr + 1'b1;
          if (init_addr == LAST_NODE_ADDR) state <= ST_IDLE;
        end

        ST_IDLE: begin
          if (desc_fire) begin
            win_overflow <= 1'b0;
            win_internal <= 1'b0;
            if (desc_reason != {REASON_W{1'b0}}) begin
              state <= ST_SKIP;
            end else begin
              cur_tag     <= next_tag;
              scrub_count <= {SCRUB_CNT_W{1'b0}};
              state       <= ST_SCRUB;
            end
          end
        end

        ST_SKIP: begin
          if (def_fire && def_end) begin
            res_pending <= 1'b1;
            art_pending <= (win_type == WIN_A);
            state       <= ST_RESULT;
          end
        end

        ST_SCRUB: begin
          scrub_addr  <= (scrub_addr == SCRUB_END) ? {SCRUB_W{1'b0}} : scrub_addr + 1'b1;
          scrub_count <= scrub_count + 1'b1;
          if (scrub_count == SCRUB_LAST) begin
            def_count <= {DCOUNT_W{1'b0}};
            state     <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          if (def_fire) begin
            if (def_end) begin
              if (win_overflow) begin
                overflow_pulse <= 1'b1;
                res_pending    <= 1'b1;
                art_pending    <= (win_type == WIN_A);
                state          <= ST_RESULT;
              end else begin
                list_phase  <= 1'b0;
                list_idx    <= {LIST_IDX_W{1'b0}};
                list_len    <= def_count;
                next_len    <= {LIST_IDX_W{1'b0}};
                scanned_any <= 1'b0;
                fu_len      <= {FCOUNT_W{1'b0}};
                state       <= ST_LIST;
              end
            end else if (load_full) begin
              win_overflow <= 1'b1;
            end else begin
              def_count <= def_count + 1'b1;
            end
          end
        end

        ST_LIST: begin
          list_ahead <= 1'b0;
          if (list_idx == list_len) begin
            scan_valid <= 1'b0;
            if (scanned_any) begin
              fu_idx <= {FCOUNT_W{1'b0}};
              state  <= ST_FNEXT;
            end else begin
              peel_start <= 1'b1;
              state      <= ST_PEEL;
            end
          end else begin
            list_idx <= list_idx + 1'b1;
            state    <= ST_HEAD;
          end
        end

        ST_HEAD: begin
          cl_root    <= ol_rdata;
          list_ahead <= (list_idx != list_len);
          if (list_idx != list_len) list_idx <= list_idx + 1'b1;
          state <= ST_CHECK;
        end

        ST_CHECK: begin
          header_due <= 1'b0;
          if (check_read) begin
            if (header_due) begin
              pend_valid <= 1'b1;
              pend_root  <= scan_root;
              pend_entry <= entry_scanned;
            end
          end else begin
            pend_valid <= 1'b0;
          end
          if (scan_take) begin
            scan_valid  <= 1'b1;
            scan_root   <= cl_root;
            next_len    <= next_len + 1'b1;
            scanned_any <= 1'b1;
            entry_a     <= cl_rdata;
            kept_any    <= 1'b0;
            walk_first  <= 1'b1;
            state       <= cl_rdata[CL_LIVE] ? ST_WALK : ST_DRAIN;
          end else if (list_ahead) begin
            cl_root    <= ol_rdata;
            list_ahead <= (list_idx != list_len);
            if (list_idx != list_len) list_idx <= list_idx + 1'b1;
          end else begin
            state <= ST_LIST;
          end
        end

        // With the next header read ahead, its check follows the walk at
        // once and the header of this cluster is written behind it. An entry
        // naming this cluster again reads a stale header, so it is skipped.
        ST_WALK: begin
          walk_first <= 1'b0;
          if (walk_first) header_ahead <= list_ahead;
          if (walk_last) begin
            header_ahead <= 1'b0;
            if (walk_ahead) begin
              header_due <= 1'b1;
              cl_root    <= ol_rdata;
              list_ahead <= (list_idx != list_len);
              if (list_idx != list_len) list_idx <= list_idx + 1'b1;
              state <= ST_CHECK;
            end else begin
              state <= ST_DRAIN;
            end
          end
        end

        ST_DRAIN: begin
          state <= list_ahead ? ST_HEAD : ST_LIST;
        end

        ST_FNEXT: begin
        end

        ST_FENTRY, ST_FDIR: begin
          fu_node  <= src_node;
          fu_hint  <= src_hint;
          fu_dir   <= pick_dir;
          fu_bnd   <= pick_bnd;
          fu_other <= pick_other;
          fu_mask  <= src_mask & ~({{(NUM_DIRS - 1) {1'b0}}, 1'b1} << pick_dir);
          walk_cur <= src_hint;
          state    <= ST_FROOT_A;
        end

        ST_FROOT_A: begin
          if (root_found) begin
            root_a  <= walk_cur;
            entry_a <= cl_rdata;
            if (!fu_bnd) state <= ST_FMEET;
          end else begin
            walk_cur <= cl_rparent;
          end
        end

        ST_FMEET: begin
          if (node_rtag == cur_tag) begin
            ptr_m    <= node_rptr;
            walk_cur <= node_rptr;
            state    <= ST_FROOT_B;
          end
        end

        ST_FROOT_B: begin
          if (root_found) begin
            root_b  <= walk_cur;
            entry_b <= cl_rdata;
            state   <= ST_FUNION;
          end else begin
            walk_cur <= cl_rparent;
          end
        end

        ST_FUNION: begin
          if (root_a != root_b) begin
            next_len <= next_len + 1'b1;
            state    <= ST_FLOSER;
          end
        end

        ST_FLOSER: begin
        end

        ST_PEEL: begin
          state <= ST_PWAIT;
        end

        ST_PWAIT: begin
          if (peel_done) begin
            win_internal   <= peel_internal_error;
            internal_pulse <= peel_internal_error;
            res_pending    <= 1'b1;
            art_pending    <= (win_type == WIN_A);
            state          <= ST_RESULT;
          end
        end

        ST_RESULT: begin
          if (res_fire) res_pending <= 1'b0;
          if (art_fire) art_pending <= 1'b0;
          if (!res_left && !art_left) state <= ST_IDLE;
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase

      // next direction, next fusion entry or next growth round
      if (fu_edge_done && (fu_mask != {NUM_DIRS{1'b0}})) state <= ST_FDIR;
      if (fu_advance) begin
        if (fu_idx == fu_len) begin
          list_phase  <= ~list_phase;
          list_idx    <= {LIST_IDX_W{1'b0}};
          list_len    <= next_len;
          next_len    <= {LIST_IDX_W{1'b0}};
          scanned_any <= 1'b0;
          fu_len      <= {FCOUNT_W{1'b0}};
          state       <= ST_LIST;
        end else begin
          fu_idx <= fu_idx + 1'b1;
          state  <= ST_FENTRY;
        end
      end
    end
  end

  // Window fields
  always @(posedge clk) begin
    if (desc_fire) begin
      win_type       <= desc_type;
      win_seq        <= desc_seq;
      win_index      <= desc_index;
      win_rounds     <= desc_rounds;
      win_open_below <= desc_open_below;
      win_open_above <= desc_open_above;
      win_core_first <= desc_core_first;
      win_core_last  <= desc_core_last;
      win_ws         <= desc_ws;
      win_wt         <= desc_wt;
      win_last       <= desc_last;
      win_reason     <= desc_reason;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire [REASON_W-1:0] final_reason = win_reason
      | ({{(REASON_W - 1) {1'b0}}, win_overflow} << REASON_OVERFLOW)
      | ({{(REASON_W - 1) {1'b0}}, win_internal} << REASON_INTERNAL);
  wire decoded = (final_reason == {REASON_W{1'b0}});

  assign desc_ready     = (state == ST_IDLE) && !peel_busy;
  assign def_ready      = (state == ST_LOAD) || (state == ST_SKIP);
  assign busy           = (state != ST_IDLE);
  assign overflow_event = overflow_pulse;
  assign internal_event = internal_pulse;

  assign res_valid      = (state == ST_RESULT) && res_pending;
  assign res_seq        = win_seq;
  assign res_index      = win_index;
  assign res_type       = win_type;
  assign res_last       = win_last;
  assign res_frame      = decoded ? peel_frame : {NUM_QUBITS{1'b0}};
  assign res_flip       = decoded && peel_flip;
  assign res_reason     = final_reason;

  assign art_valid      = (state == ST_RESULT) && art_pending;
  assign art_seq        = win_seq;
  assign art_invalid    = !decoded;
  assign art_below      = decoded ? peel_art_below : {NUM_STABS{1'b0}};
  assign art_above      = decoded ? peel_art_above : {NUM_STABS{1'b0}};

endmodule
