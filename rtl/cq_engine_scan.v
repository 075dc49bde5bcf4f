// ============================================================================
// cq_engine_scan.v : defect load and odd-cluster frontier scan
// ============================================================================

module cq_engine_scan #(
    parameter integer D               = 17,
    parameter integer MAX_DEFECTS     = 1024,
    parameter integer RING_SLOTS      = 8,
    parameter integer WROUND_BITS     = $clog2(3 * D + 1),
    parameter integer STAB_BITS       = $clog2((D * D - 1) / 2),
    parameter integer NODE_BITS       = WROUND_BITS + STAB_BITS,
    parameter integer NODE_ADDR_BITS  = $clog2(3 * D * ((D * D - 1) / 2)),
    parameter integer DEFECT_BITS     = $clog2(MAX_DEFECTS),
    parameter integer DCOUNT_BITS     = DEFECT_BITS + 1,
    parameter integer TAG_BITS        = 8,
    parameter integer DIR_COUNT       = 6,
    parameter integer NODE_ENTRY_BITS = TAG_BITS + DEFECT_BITS,
    parameter integer CL_BITS         = 4 * NODE_BITS + 2 * DEFECT_BITS + 9,
    parameter integer FUSION_BITS     = NODE_BITS + DIR_COUNT + DEFECT_BITS,
    parameter integer LIST_ADDR_BITS  = DEFECT_BITS + 2,
    parameter integer LIST_IDX_BITS   = DEFECT_BITS + 1,
    parameter integer FCOUNT_BITS     = NODE_ADDR_BITS + 1
) (
    input                        clk,
    input                        rst_n,
    input  [       TAG_BITS-1:0] cur_tag,
    input                        load_clear,
    input                        load_active,
    input                        def_fire,
    input                        def_end,
    input  [    WROUND_BITS-1:0] def_round,
    input  [      STAB_BITS-1:0] def_stab,
    output [    DCOUNT_BITS-1:0] def_count,
    output                       load_full,
    input                        scan_start,
    input                        round_start,
    input                        union_append,
    output                       scan_done,
    output                       scanned_any,
    output                       scan_take,
    output [  LIST_IDX_BITS-1:0] next_len,
    output [    FCOUNT_BITS-1:0] fusion_len,
    output [ LIST_ADDR_BITS-1:0] append_addr,
    output                       node_en,
    output [ NODE_ADDR_BITS-1:0] node_addr,
    output [NODE_ENTRY_BITS-1:0] node_wdata,
    output                       cl_en,
    output                       cl_we,
    output [    DEFECT_BITS-1:0] cl_addr,
    output [        CL_BITS-1:0] cl_wdata,
    input  [        CL_BITS-1:0] cl_rdata,
    output                       link_en,
    output                       link_we,
    output [ NODE_ADDR_BITS-1:0] link_addr,
    output [      NODE_BITS-1:0] link_wdata,
    input  [      NODE_BITS-1:0] link_rdata,
    output                       fl_en,
    output [ NODE_ADDR_BITS-1:0] fl_addr,
    output [    FUSION_BITS-1:0] fl_wdata,
    output                       ol_re,
    output [ LIST_ADDR_BITS-1:0] ol_raddr,
    input  [    DEFECT_BITS-1:0] ol_rdata,
    output                       ol_we,
    output [ LIST_ADDR_BITS-1:0] ol_waddr,
    output [    DEFECT_BITS-1:0] ol_wdata,
    output                       edge_req,
    output [      NODE_BITS-1:0] edge_node,
    input                        edge_rsp_grow,
    input  [      NODE_BITS-1:0] edge_rsp_node,
    input  [      DIR_COUNT-1:0] edge_rsp_new,
    input                        edge_rsp_open
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"
  `include "cq_flat_addr.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [DCOUNT_W-1:0] DEFECT_LIMIT = MAX_DEFECTS[DCOUNT_W-1:0];

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam integer SC_W = 3;
  localparam [SC_W-1:0] SC_IDLE = 3'd0;
  localparam [SC_W-1:0] SC_FETCH = 3'd1;
  localparam [SC_W-1:0] SC_LATCH = 3'd2;
  localparam [SC_W-1:0] SC_HEAD = 3'd3;
  localparam [SC_W-1:0] SC_CHECK = 3'd4;
  localparam [SC_W-1:0] SC_GROW = 3'd5;
  localparam [SC_W-1:0] SC_STEP = 3'd6;
  localparam [SC_W-1:0] SC_END = 3'd7;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg [SC_W-1:0] state_reg;
  reg [DCOUNT_W-1:0] def_count_reg;
  reg list_phase_reg;
  reg [LIST_IDX_BITS-1:0] list_idx_reg;
  reg [LIST_IDX_BITS-1:0] list_len_reg;
  reg [LIST_IDX_BITS-1:0] next_len_reg;
  reg scanned_any_reg;
  reg [FCOUNT_BITS-1:0] fusion_len_reg;

  reg [DEFECT_W-1:0] root_reg;
  reg pre_read_reg;
  reg pre_valid_reg;
  reg [DEFECT_W-1:0] pre_root_reg;
  // its seen, live and head fields are replaced, never read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CL_W-1:0] entry_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NODE_W-1:0] node_reg;
  reg kept_any_reg;
  reg [NODE_W-1:0] kept_head_reg;
  reg [NODE_W-1:0] kept_last_reg;
  reg pend_valid_reg;
  reg [NODE_W-1:0] pend_node_reg;
  reg [NUM_DIRS-1:0] pend_new_reg;
  reg pend_open_reg;

  // --------------------------------------------------------------------------
  // Load
  // --------------------------------------------------------------------------
  wire [NODE_W-1:0] def_node = {def_round, def_stab};
  wire [DEFECT_W-1:0] def_idx = def_count_reg[DEFECT_W-1:0];
  wire load_write = load_active && def_fire && !def_end && !load_full;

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
  // Root check
  // --------------------------------------------------------------------------
  // A root is walked once per round. One seen bit per round parity is set by
  // the walk and both are cleared by a union, so no clearing pass is run.
  wire [DEFECT_W-1:0] cl_rparent = cl_rdata[CL_PARENT+:DEFECT_W];
  wire [1:0] cl_rseen = cl_rdata[CL_SEEN+:2];
  wire cl_rodd = cl_rdata[CL_PARITY] && !cl_rdata[CL_BOUNDARY];
  wire take = (cl_rparent == root_reg) && cl_rodd && !cl_rseen[list_phase_reg];
  wire list_more = (list_idx_reg != list_len_reg);

  wire [NODE_W-1:0] entry_tail = entry_reg[CL_TAIL+:NODE_W];
  wire walk_last = (node_reg == entry_tail);

  // --------------------------------------------------------------------------
  // Kept frontier
  // --------------------------------------------------------------------------
  // The response of each node is held one step and applied in the next
  // response cycle or at the end, when the link port is free of reads.
  wire pend_apply = pend_valid_reg && ((state_reg == SC_STEP) || (state_reg == SC_END));
  wire keep_node = pend_apply && pend_open_reg;
  wire kept_any_next = kept_any_reg || keep_node;
  wire [NODE_W-1:0] kept_head_next = (keep_node && !kept_any_reg) ? pend_node_reg : kept_head_reg;
  wire [NODE_W-1:0] kept_last_next = keep_node ? pend_node_reg : kept_last_reg;
  wire fusion_write = pend_apply && (pend_new_reg != {NUM_DIRS{1'b0}});
  wire [1:0] seen_mark = list_phase_reg ? 2'b10 : 2'b01;

  wire [CL_W-1:0] entry_scanned = {
    seen_mark, kept_any_next, kept_last_next, kept_head_next, entry_reg[CL_HEAD-1:0]
  };

  // --------------------------------------------------------------------------
  // State machine
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= SC_IDLE;
      def_count_reg   <= {DCOUNT_W{1'b0}};
      list_phase_reg  <= 1'b0;
      list_idx_reg    <= {LIST_IDX_BITS{1'b0}};
      list_len_reg    <= {LIST_IDX_BITS{1'b0}};
      next_len_reg    <= {LIST_IDX_BITS{1'b0}};
      scanned_any_reg <= 1'b0;
      fusion_len_reg  <= {FCOUNT_BITS{1'b0}};
      pre_read_reg    <= 1'b0;
      pre_valid_reg   <= 1'b0;
      kept_any_reg    <= 1'b0;
      pend_valid_reg  <= 1'b0;
    end else begin
      if (load_clear) def_count_reg <= {DCOUNT_W{1'b0}};
      else if (load_write) def_count_reg <= def_count_reg + 1'b1;

      if (union_append) next_len_reg <= next_len_reg + 1'b1;

      if (pend_apply) begin
        kept_any_reg  <= kept_any_next;
        kept_head_reg <= kept_head_next;
        kept_last_reg <= kept_last_next;
        if (fusion_write) fusion_len_reg <= fusion_len_reg + 1'b1;
      end

      case (state_reg)
        SC_FETCH: begin
          if (list_more) begin
            list_idx_reg <= list_idx_reg + 1'b1;
            state_reg    <= SC_LATCH;
          end else begin
            state_reg <= SC_IDLE;
          end
        end

        SC_LATCH: begin
          root_reg  <= ol_rdata;
          state_reg <= SC_HEAD;
        end

        // the next entry is read while the header is read
        SC_HEAD: begin
          pre_read_reg <= list_more;
          if (list_more) list_idx_reg <= list_idx_reg + 1'b1;
          state_reg <= SC_CHECK;
        end

        SC_CHECK: begin
          pre_valid_reg <= pre_read_reg;
          if (pre_read_reg) pre_root_reg <= ol_rdata;
          if (take) begin
            entry_reg       <= cl_rdata;
            node_reg        <= cl_rdata[CL_HEAD+:NODE_W];
            kept_any_reg    <= 1'b0;
            scanned_any_reg <= 1'b1;
            state_reg       <= cl_rdata[CL_LIVE] ? SC_GROW : SC_END;
          end else if (pre_read_reg) begin
            root_reg      <= ol_rdata;
            pre_valid_reg <= 1'b0;
            state_reg     <= SC_HEAD;
          end else begin
            state_reg <= SC_FETCH;
          end
        end

        SC_GROW: begin
          state_reg <= SC_STEP;
        end

        SC_STEP: begin
          pend_valid_reg <= edge_rsp_grow;
          pend_node_reg  <= edge_rsp_node;
          pend_new_reg   <= edge_rsp_new;
          pend_open_reg  <= edge_rsp_open;
          if (walk_last) begin
            state_reg <= SC_END;
          end else begin
            node_reg  <= link_rdata;
            state_reg <= SC_GROW;
          end
        end

        // An entry naming this root again reads the header written here,
        // with its seen bit set, so it is skipped.
        SC_END: begin
          pend_valid_reg <= 1'b0;
          next_len_reg   <= next_len_reg + 1'b1;
          if (pre_valid_reg) begin
            root_reg      <= pre_root_reg;
            pre_valid_reg <= 1'b0;
            state_reg     <= SC_HEAD;
          end else begin
            state_reg <= SC_FETCH;
          end
        end

        default: begin
          state_reg <= SC_IDLE;
        end
      endcase

      // first round after the load, or the next round after fusion
      if (scan_start || round_start) begin
        list_phase_reg  <= round_start ? ~list_phase_reg : 1'b0;
        list_idx_reg    <= {LIST_IDX_BITS{1'b0}};
        list_len_reg    <= round_start ? next_len_reg : def_count_reg;
        next_len_reg    <= {LIST_IDX_BITS{1'b0}};
        scanned_any_reg <= 1'b0;
        fusion_len_reg  <= {FCOUNT_BITS{1'b0}};
        pre_valid_reg   <= 1'b0;
        state_reg       <= SC_FETCH;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table requests
  // --------------------------------------------------------------------------
  wire in_fetch = (state_reg == SC_FETCH) && list_more;
  wire in_head = (state_reg == SC_HEAD);
  wire in_grow = (state_reg == SC_GROW);
  wire in_end = (state_reg == SC_END);

  assign node_en     = load_write;
  assign node_addr   = flat_addr(def_node);
  assign node_wdata  = {cur_tag, def_idx};

  assign cl_en       = load_write || in_head || in_end;
  assign cl_we       = load_write || in_end;
  assign cl_addr     = load_write ? def_idx : root_reg;
  assign cl_wdata    = load_write ? entry_loaded : entry_scanned;

  assign link_en     = in_grow || (keep_node && kept_any_reg);
  assign link_we     = !in_grow;
  assign link_addr   = in_grow ? flat_addr(node_reg) : flat_addr(kept_last_reg);
  assign link_wdata  = pend_node_reg;

  assign fl_en       = fusion_write;
  assign fl_addr     = fusion_len_reg[NODE_ADDR_W-1:0];
  assign fl_wdata    = {pend_node_reg, pend_new_reg, root_reg};

  assign ol_re       = in_fetch || (in_head && list_more);
  assign ol_raddr    = {list_phase_reg, list_idx_reg};
  assign ol_we       = load_write || in_end;
  assign ol_waddr    = load_write ? {2'b00, def_idx} : append_addr;
  assign ol_wdata    = load_write ? def_idx : root_reg;

  assign edge_req    = in_grow;
  assign edge_node   = node_reg;

  assign def_count   = def_count_reg;
  assign load_full   = (def_count_reg == DEFECT_LIMIT);
  assign scan_done   = (state_reg == SC_FETCH) && !list_more;
  assign scanned_any = scanned_any_reg;
  assign scan_take   = (state_reg == SC_CHECK) && take;
  assign next_len    = next_len_reg;
  assign fusion_len  = fusion_len_reg;
  assign append_addr = {~list_phase_reg, next_len_reg};

endmodule
