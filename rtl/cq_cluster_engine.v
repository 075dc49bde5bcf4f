// ============================================================================
// cq_cluster_engine.v : union-find window engine slice
// ============================================================================

module cq_cluster_engine #(
    parameter  integer D           = 17,
    parameter  integer CHECK_TYPE  = 0,
    parameter  integer MAX_DEFECTS = 1024,
    parameter  integer RING_SLOTS  = 8,
    localparam integer WROUND_BITS = $clog2(3 * D + 1),
    localparam integer STAB_BITS   = $clog2((D * D - 1) / 2),
    localparam integer STAB_COUNT  = (D * D - 1) / 2,
    localparam integer QUBIT_COUNT = D * D,
    localparam integer SEQ_BITS    = 16,
    localparam integer INDEX_BITS  = 16,
    localparam integer WEIGHT_BITS = 3,
    localparam integer REASON_BITS = 5
) (
    input                    clk,
    input                    rst_n,
    input                    desc_valid,
    output                   desc_ready,
    input                    desc_type,
    input  [   SEQ_BITS-1:0] desc_seq,
    input  [ INDEX_BITS-1:0] desc_index,
    input  [WROUND_BITS-1:0] desc_rounds,
    input                    desc_open_below,
    input                    desc_open_above,
    input  [WROUND_BITS-1:0] desc_core_first,
    input  [WROUND_BITS-1:0] desc_core_last,
    input  [WEIGHT_BITS-1:0] desc_ws,
    input  [WEIGHT_BITS-1:0] desc_wt,
    input                    desc_last,
    input  [REASON_BITS-1:0] desc_reason,
    input                    def_valid,
    output                   def_ready,
    input  [WROUND_BITS-1:0] def_round,
    input  [  STAB_BITS-1:0] def_stab,
    input                    def_end,
    output                   res_valid,
    input                    res_ready,
    output [   SEQ_BITS-1:0] res_seq,
    output [ INDEX_BITS-1:0] res_index,
    output                   res_type,
    output                   res_last,
    output [QUBIT_COUNT-1:0] res_frame,
    output                   res_flip,
    output [REASON_BITS-1:0] res_reason,
    output                   art_valid,
    input                    art_ready,
    output [   SEQ_BITS-1:0] art_seq,
    output                   art_invalid,
    output [ STAB_COUNT-1:0] art_below,
    output [ STAB_COUNT-1:0] art_above,
    output                   busy,
    output                   overflow_event,
    output                   internal_event
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LIST_IDX_W = DEFECT_W + 1;
  localparam integer LIST_ADDR_W = DEFECT_W + 2;
  localparam integer FCOUNT_W = NODE_ADDR_W + 1;

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  localparam integer STATE_W = 5;
  localparam [STATE_W-1:0] ST_INIT = 5'd0;
  localparam [STATE_W-1:0] ST_IDLE = 5'd1;
  localparam [STATE_W-1:0] ST_SKIP = 5'd2;
  localparam [STATE_W-1:0] ST_SCRUB = 5'd3;
  localparam [STATE_W-1:0] ST_LOAD = 5'd4;
  localparam [STATE_W-1:0] ST_SCAN = 5'd5;
  localparam [STATE_W-1:0] ST_FUSE = 5'd6;
  localparam [STATE_W-1:0] ST_PEEL = 5'd7;
  localparam [STATE_W-1:0] ST_RESULT = 5'd8;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg [STATE_W-1:0] state_reg;
  reg [TAG_W-1:0] cur_tag_reg;
  reg win_type_reg;
  reg [SEQ_W-1:0] win_seq_reg;
  reg [SEGIDX_W-1:0] win_index_reg;
  reg [WROUND_W-1:0] win_rounds_reg;
  reg win_open_below_reg;
  reg win_open_above_reg;
  reg [WROUND_W-1:0] win_core_first_reg;
  reg [WROUND_W-1:0] win_core_last_reg;
  reg [WEIGHT_W-1:0] win_ws_reg;
  reg [WEIGHT_W-1:0] win_wt_reg;
  reg win_last_reg;
  reg [REASON_W-1:0] win_reason_reg;
  reg win_overflow_reg;
  reg win_internal_reg;
  reg res_pending_reg;
  reg art_pending_reg;
  reg overflow_pulse_reg;
  reg internal_pulse_reg;
  reg peel_start_reg;

  // Names read by the formal harness
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STATE_W-1:0] state = state_reg;
  wire [TAG_W-1:0] cur_tag = cur_tag_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  wire desc_fire = desc_valid && desc_ready;
  wire def_fire = def_valid && def_ready;
  wire res_fire = res_valid && res_ready;
  wire art_fire = art_valid && art_ready;
  wire res_left = res_pending_reg && !res_fire;
  wire art_left = art_pending_reg && !art_fire;
  wire [TAG_W-1:0] next_tag = (cur_tag_reg == TAG_LAST) ? 8'd1 : cur_tag_reg + 8'd1;

  wire in_init = (state_reg == ST_INIT);
  wire in_scrub = (state_reg == ST_SCRUB);
  wire in_load = (state_reg == ST_LOAD);
  wire in_scan = (state_reg == ST_SCAN);
  wire in_fuse = (state_reg == ST_FUSE);
  wire in_peel = (state_reg == ST_PEEL);

  // --------------------------------------------------------------------------
  // Table ports
  // --------------------------------------------------------------------------
  wire node_en;
  wire node_we;
  wire [NODE_ADDR_W-1:0] node_addr_sel;
  wire [NODE_ENTRY_W-1:0] node_wdata;
  wire [NODE_ENTRY_W-1:0] node_rdata;

  wire cl_en;
  wire cl_we;
  wire [DEFECT_W-1:0] cl_addr;
  wire [CL_W-1:0] cl_wdata;
  wire [CL_W-1:0] cl_rdata;

  wire link_en;
  wire link_we;
  wire [NODE_ADDR_W-1:0] link_addr;
  wire [NODE_W-1:0] link_wdata;
  wire [NODE_W-1:0] link_rdata;

  wire fl_en;
  wire fl_we;
  wire [NODE_ADDR_W-1:0] fl_addr;
  wire [FUSION_W-1:0] fl_wdata;
  wire [FUSION_W-1:0] fl_rdata;

  wire ol_re;
  wire [LIST_ADDR_W-1:0] ol_raddr;
  wire [DEFECT_W-1:0] ol_rdata;
  wire ol_we;
  wire [LIST_ADDR_W-1:0] ol_waddr;
  wire [DEFECT_W-1:0] ol_wdata;

  wire edge_clear;
  wire [NODE_ADDR_W-1:0] edge_clear_addr;
  wire edge_req;
  wire edge_grow;
  wire [NODE_W-1:0] edge_node;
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
      .link_en   (link_en),
      .link_we   (link_we),
      .link_addr (link_addr),
      .link_wdata(link_wdata),
      .link_rdata(link_rdata),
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
      .cur_tag    (cur_tag_reg),
      .rounds     (win_rounds_reg),
      .open_below (win_open_below_reg),
      .open_above (win_open_above_reg),
      .weight_s   (win_ws_reg),
      .weight_t   (win_wt_reg),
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
  // Tag initialization and scrub
  // --------------------------------------------------------------------------
  wire init_last;
  wire scrub_last;

  cq_engine_scrub #(
      .D          (D),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_active (in_init),
      .scrub_active(in_scrub),
      .init_last   (init_last),
      .scrub_last  (scrub_last),
      .clear_valid (edge_clear),
      .clear_addr  (edge_clear_addr)
  );

  // --------------------------------------------------------------------------
  // Load and scan
  // --------------------------------------------------------------------------
  wire [DCOUNT_W-1:0] def_count;
  wire load_full;
  wire scan_start = in_load && def_fire && def_end && !win_overflow_reg;
  wire round_start;
  wire union_append;
  wire scan_done;
  wire scanned_any;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire scan_take;
  wire [LIST_IDX_W-1:0] next_len;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FCOUNT_W-1:0] fusion_len;
  wire [LIST_ADDR_W-1:0] append_addr;
  wire scan_node_en;
  wire [NODE_ADDR_W-1:0] scan_node_addr;
  wire [NODE_ENTRY_W-1:0] scan_node_wdata;
  wire scan_cl_en;
  wire scan_cl_we;
  wire [DEFECT_W-1:0] scan_cl_addr;
  wire [CL_W-1:0] scan_cl_wdata;
  wire scan_link_en;
  wire scan_link_we;
  wire [NODE_ADDR_W-1:0] scan_link_addr;
  wire [NODE_W-1:0] scan_link_wdata;
  wire scan_fl_en;
  wire [NODE_ADDR_W-1:0] scan_fl_addr;
  wire scan_ol_we;
  wire [LIST_ADDR_W-1:0] scan_ol_waddr;
  wire [DEFECT_W-1:0] scan_ol_wdata;
  wire [NODE_W-1:0] scan_edge_node;

  cq_engine_scan #(
      .D          (D),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_scan (
      .clk          (clk),
      .rst_n        (rst_n),
      .cur_tag      (cur_tag_reg),
      .load_clear   (scrub_last),
      .load_active  (in_load),
      .def_fire     (def_fire),
      .def_end      (def_end),
      .def_round    (def_round),
      .def_stab     (def_stab),
      .def_count    (def_count),
      .load_full    (load_full),
      .scan_start   (scan_start),
      .round_start  (round_start),
      .union_append (union_append),
      .scan_done    (scan_done),
      .scanned_any  (scanned_any),
      .scan_take    (scan_take),
      .next_len     (next_len),
      .fusion_len   (fusion_len),
      .append_addr  (append_addr),
      .node_en      (scan_node_en),
      .node_addr    (scan_node_addr),
      .node_wdata   (scan_node_wdata),
      .cl_en        (scan_cl_en),
      .cl_we        (scan_cl_we),
      .cl_addr      (scan_cl_addr),
      .cl_wdata     (scan_cl_wdata),
      .cl_rdata     (cl_rdata),
      .link_en      (scan_link_en),
      .link_we      (scan_link_we),
      .link_addr    (scan_link_addr),
      .link_wdata   (scan_link_wdata),
      .link_rdata   (link_rdata),
      .fl_en        (scan_fl_en),
      .fl_addr      (scan_fl_addr),
      .fl_wdata     (fl_wdata),
      .ol_re        (ol_re),
      .ol_raddr     (ol_raddr),
      .ol_rdata     (ol_rdata),
      .ol_we        (scan_ol_we),
      .ol_waddr     (scan_ol_waddr),
      .ol_wdata     (scan_ol_wdata),
      .edge_req     (edge_grow),
      .edge_node    (scan_edge_node),
      .edge_rsp_grow(edge_rsp_grow),
      .edge_rsp_node(edge_rsp_node),
      .edge_rsp_new (edge_rsp_new),
      .edge_rsp_open(edge_rsp_open)
  );

  // --------------------------------------------------------------------------
  // Fusion and union
  // --------------------------------------------------------------------------
  wire fusion_start = in_scan && scan_done && scanned_any;
  wire fusion_done;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire root_walk;
  wire root_found;
  wire [DEFECT_W-1:0] walk_cur;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fuse_node_en;
  wire fuse_node_we;
  wire [NODE_ADDR_W-1:0] fuse_node_addr;
  wire [NODE_ENTRY_W-1:0] fuse_node_wdata;
  wire fuse_cl_en;
  wire fuse_cl_we;
  wire [DEFECT_W-1:0] fuse_cl_addr;
  wire [CL_W-1:0] fuse_cl_wdata;
  wire fuse_link_en;
  wire [NODE_ADDR_W-1:0] fuse_link_addr;
  wire [NODE_W-1:0] fuse_link_wdata;
  wire fuse_fl_en;
  wire [NODE_ADDR_W-1:0] fuse_fl_addr;
  wire fuse_ol_we;
  wire [LIST_ADDR_W-1:0] fuse_ol_waddr;
  wire [DEFECT_W-1:0] fuse_ol_wdata;

  assign round_start = in_fuse && fusion_done;

  cq_engine_fusion #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_fusion (
      .clk         (clk),
      .rst_n       (rst_n),
      .cur_tag     (cur_tag_reg),
      .rounds      (win_rounds_reg),
      .start       (fusion_start),
      .fusion_len  (fusion_len),
      .append_addr (append_addr),
      .done        (fusion_done),
      .union_append(union_append),
      .root_walk   (root_walk),
      .root_found  (root_found),
      .walk_cur    (walk_cur),
      .node_en     (fuse_node_en),
      .node_we     (fuse_node_we),
      .node_addr   (fuse_node_addr),
      .node_wdata  (fuse_node_wdata),
      .node_rdata  (node_rdata),
      .cl_en       (fuse_cl_en),
      .cl_we       (fuse_cl_we),
      .cl_addr     (fuse_cl_addr),
      .cl_wdata    (fuse_cl_wdata),
      .cl_rdata    (cl_rdata),
      .link_en     (fuse_link_en),
      .link_addr   (fuse_link_addr),
      .link_wdata  (fuse_link_wdata),
      .fl_en       (fuse_fl_en),
      .fl_addr     (fuse_fl_addr),
      .fl_rdata    (fl_rdata),
      .ol_we       (fuse_ol_we),
      .ol_waddr    (fuse_ol_waddr),
      .ol_wdata    (fuse_ol_wdata)
  );

  // --------------------------------------------------------------------------
  // Peeler
  // --------------------------------------------------------------------------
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
      .start         (peel_start_reg),
      .win_type      (win_type_reg),
      .rounds        (win_rounds_reg),
      .open_below    (win_open_below_reg),
      .open_above    (win_open_above_reg),
      .core_first    (win_core_first_reg),
      .core_last     (win_core_last_reg),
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
  // Table ownership by phase
  // --------------------------------------------------------------------------
  // Each phase drives its tables alone, and every select below is a state
  // flop. The peeler owns the cluster, edge and link ports while it runs,
  // and it never reads and writes the link table in one cycle.
  wire peel_link_en = in_peel && (peel_link_rd_en || peel_link_wr_en);

  assign node_en = in_init || (in_scrub && edge_clear) || scan_node_en || fuse_node_en;
  assign node_we = in_init || in_scrub || in_load || fuse_node_we;
  assign node_addr_sel   = (in_init || in_scrub) ? edge_clear_addr
      : in_load ? scan_node_addr : fuse_node_addr;
  assign node_wdata      = (in_init || in_scrub) ? {NODE_ENTRY_W{1'b0}}
      : in_load ? scan_node_wdata : fuse_node_wdata;

  assign cl_en = scan_cl_en || fuse_cl_en || (in_peel && peel_cl_rd_en);
  assign cl_we = in_fuse ? fuse_cl_we : (in_load || in_scan) && scan_cl_we;
  assign cl_addr = in_fuse ? fuse_cl_addr : in_peel ? peel_cl_rd_addr : scan_cl_addr;
  assign cl_wdata = in_fuse ? fuse_cl_wdata : scan_cl_wdata;

  assign link_en = scan_link_en || fuse_link_en || peel_link_en;
  assign link_we = in_fuse || (in_scan && scan_link_we) || (in_peel && peel_link_wr_en);
  assign link_addr       = in_fuse ? fuse_link_addr
      : in_peel ? (peel_link_wr_en ? peel_link_wr_addr : peel_link_rd_addr) : scan_link_addr;
  assign link_wdata = in_fuse ? fuse_link_wdata : in_peel ? peel_link_wr_data : scan_link_wdata;

  assign fl_en = scan_fl_en || fuse_fl_en;
  assign fl_we = in_scan;
  assign fl_addr = in_fuse ? fuse_fl_addr : scan_fl_addr;

  assign ol_we = scan_ol_we || fuse_ol_we;
  assign ol_waddr = in_fuse ? fuse_ol_waddr : scan_ol_waddr;
  assign ol_wdata = in_fuse ? fuse_ol_wdata : scan_ol_wdata;

  assign edge_req = edge_grow || (in_peel && peel_edge_rd_en);
  assign edge_node = in_peel ? peel_edge_rd_node : scan_edge_node;

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= ST_INIT;
      cur_tag_reg        <= TAG_LAST;
      win_overflow_reg   <= 1'b0;
      win_internal_reg   <= 1'b0;
      res_pending_reg    <= 1'b0;
      art_pending_reg    <= 1'b0;
      overflow_pulse_reg <= 1'b0;
      internal_pulse_reg <= 1'b0;
      peel_start_reg     <= 1'b0;
    end else begin
      overflow_pulse_reg <= 1'b0;
      internal_pulse_reg <= 1'b0;
      peel_start_reg     <= 1'b0;

      case (state_reg)
        ST_INIT: begin
          if (init_last) state_reg <= ST_IDLE;
        end

        ST_IDLE: begin
          if (desc_fire) begin
            win_overflow_reg <= 1'b0;
            win_internal_reg <= 1'b0;
            if (desc_reason != {REASON_W{1'b0}}) begin
              state_reg <= ST_SKIP;
            end else begin
              cur_tag_reg <= next_tag;
              state_reg   <= ST_SCRUB;
            end
          end
        end

        ST_SKIP: begin
          if (def_fire && def_end) begin
            res_pending_reg <= 1'b1;
            art_pending_reg <= (win_type_reg == WIN_A);
            state_reg       <= ST_RESULT;
          end
        end

        ST_SCRUB: begin
          if (scrub_last) state_reg <= ST_LOAD;
        end

        ST_LOAD: begin
          if (def_fire) begin
            if (def_end) begin
              if (win_overflow_reg) begin
                overflow_pulse_reg <= 1'b1;
                res_pending_reg    <= 1'b1;
                art_pending_reg    <= (win_type_reg == WIN_A);
                state_reg          <= ST_RESULT;
              end else begin
                state_reg <= ST_SCAN;
              end
            end else if (load_full) begin
              win_overflow_reg <= 1'b1;
            end
          end
        end

        ST_SCAN: begin
          if (scan_done) begin
            if (scanned_any) begin
              state_reg <= ST_FUSE;
            end else begin
              peel_start_reg <= 1'b1;
              state_reg      <= ST_PEEL;
            end
          end
        end

        ST_FUSE: begin
          if (fusion_done) state_reg <= ST_SCAN;
        end

        ST_PEEL: begin
          if (peel_done) begin
            win_internal_reg   <= peel_internal_error;
            internal_pulse_reg <= peel_internal_error;
            res_pending_reg    <= 1'b1;
            art_pending_reg    <= (win_type_reg == WIN_A);
            state_reg          <= ST_RESULT;
          end
        end

        ST_RESULT: begin
          if (res_fire) res_pending_reg <= 1'b0;
          if (art_fire) art_pending_reg <= 1'b0;
          if (!res_left && !art_left) state_reg <= ST_IDLE;
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Window fields
  always @(posedge clk) begin
    if (desc_fire) begin
      win_type_reg       <= desc_type;
      win_seq_reg        <= desc_seq;
      win_index_reg      <= desc_index;
      win_rounds_reg     <= desc_rounds;
      win_open_below_reg <= desc_open_below;
      win_open_above_reg <= desc_open_above;
      win_core_first_reg <= desc_core_first;
      win_core_last_reg  <= desc_core_last;
      win_ws_reg         <= desc_ws;
      win_wt_reg         <= desc_wt;
      win_last_reg       <= desc_last;
      win_reason_reg     <= desc_reason;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire [REASON_W-1:0] final_reason = win_reason_reg
      | ({{(REASON_W - 1) {1'b0}}, win_overflow_reg} << REASON_OVERFLOW)
      | ({{(REASON_W - 1) {1'b0}}, win_internal_reg} << REASON_INTERNAL);
  wire decoded = (final_reason == {REASON_W{1'b0}});

  assign desc_ready     = (state_reg == ST_IDLE) && !peel_busy;
  assign def_ready      = in_load || (state_reg == ST_SKIP);
  assign busy           = (state_reg != ST_IDLE);
  assign overflow_event = overflow_pulse_reg;
  assign internal_event = internal_pulse_reg;

  assign res_valid      = (state_reg == ST_RESULT) && res_pending_reg;
  assign res_seq        = win_seq_reg;
  assign res_index      = win_index_reg;
  assign res_type       = win_type_reg;
  assign res_last       = win_last_reg;
  assign res_frame      = decoded ? peel_frame : {NUM_QUBITS{1'b0}};
  assign res_flip       = decoded && peel_flip;
  assign res_reason     = final_reason;

  assign art_valid      = (state_reg == ST_RESULT) && art_pending_reg;
  assign art_seq        = win_seq_reg;
  assign art_invalid    = !decoded;
  assign art_below      = decoded ? peel_art_below : {NUM_STABS{1'b0}};
  assign art_above      = decoded ? peel_art_above : {NUM_STABS{1'b0}};

endmodule
