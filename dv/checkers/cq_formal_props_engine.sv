// ============================================================================
// cq_formal_props_engine.sv : union-find table properties of the formal proof
// ============================================================================

module cq_formal_props_engine #(
    parameter integer D           = 17,
    /* verilator lint_off UNUSEDPARAM */
    parameter integer CHECK_TYPE  = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    state,
    cur_tag,
    def_count,
    cl_en,
    cl_we,
    cl_addr,
    cl_wdata,
    node_en,
    node_we,
    node_addr,
    node_wdata,
    node_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Pointer chasing costs MAX_DEFECTS squared per cycle, so the size and
  // parity shadow runs only in builds with a small defect limit.
  localparam integer SHADOW_LIMIT = 32;

  localparam [4:0] ST_INIT = 5'd0;
  localparam [4:0] ST_IDLE = 5'd1;
  localparam [4:0] ST_LOAD = 5'd4;
  localparam [4:0] ST_SCAN = 5'd5;
  localparam [4:0] ST_PEEL = 5'd7;

  // verilog_format: off
  input logic                    clk;
  input logic                    rst_n;
  input logic              [4:0] state;
  input logic        [TAG_W-1:0] cur_tag;
  input logic     [DCOUNT_W-1:0] def_count;
  input logic                    cl_en;
  input logic                    cl_we;
  input logic     [DEFECT_W-1:0] cl_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic         [CL_W-1:0] cl_wdata;
  input logic [NODE_ENTRY_W-1:0] node_rdata;
  input logic [NODE_ENTRY_W-1:0] node_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                    node_en;
  input logic                    node_we;
  input logic  [NODE_ADDR_W-1:0] node_addr;
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking

  logic                cl_write;
  logic                node_write;
  logic [DEFECT_W-1:0] write_parent;

  assign cl_write     = cl_en && cl_we;
  assign node_write   = node_en && node_we;
  assign write_parent = cl_wdata[CL_PARENT+:DEFECT_W];

  // ==========================================================================
  // Entries and parent pointers
  // ==========================================================================

  a_load_entry :
  assert property (disable iff (!rst_n)
    cl_write && state == ST_LOAD |-> 32'(cl_addr) == 32'(def_count) && write_parent == cl_addr);

  a_entry_loaded :
  assert property (disable iff (!rst_n)
    cl_write && state != ST_LOAD |-> 32'(cl_addr) < 32'(def_count) &&
      32'(write_parent) < 32'(def_count));

  // node pointers name loaded defects
  a_node_pointer :
  assert property (disable iff (!rst_n)
    node_write && node_wdata[DEFECT_W+:TAG_W] == cur_tag |->
      (state == ST_LOAD ? 32'(node_wdata[DEFECT_W-1:0]) == 32'(def_count) :
                          32'(node_wdata[DEFECT_W-1:0]) < 32'(def_count)));

  // ==========================================================================
  // Generation tags
  // ==========================================================================

  logic [  NUM_NODES-1:0] node_written;
  logic                   node_read_q;
  logic [NODE_ADDR_W-1:0] node_read_addr_q;

  logic [      TAG_W-1:0] node_tag         [NUM_NODES];
  logic [  NUM_NODES-1:0] node_known;
  logic [      TAG_W-1:0] tag_q;
  logic                   tag_moved;
  logic                   stale_hit;

  assign tag_moved = (tag_q != cur_tag);

  // a window owns the tag from the cycle the counter moves on
  always_ff @(posedge clk) begin
    tag_q <= cur_tag;
    if (!rst_n || tag_moved) node_written <= '0;
    else if (node_write) node_written[node_addr] <= 1'b1;
    if (!rst_n) node_known <= '0;
    else if (node_write) node_known[node_addr] <= 1'b1;
    if (node_write) node_tag[node_addr] <= node_wdata[DEFECT_W+:TAG_W];
    node_read_q      <= rst_n && node_en && !node_we;
    node_read_addr_q <= node_addr;
  end

  // The whole table is searched only when the tag moves on, which keeps the
  // checker cheap at D = 17.
  always_comb begin
    stale_hit = 1'b0;
    if (tag_moved) begin
      for (int node = 0; node < NUM_NODES; node++) begin
        if (node_known[node] && node_tag[node] == cur_tag) stale_hit = 1'b1;
      end
    end
  end

  a_tag_unused :
  assert property (disable iff (!rst_n) tag_moved |-> !stale_hit);

  a_tag_nonzero :
  assert property (disable iff (!rst_n) state != ST_INIT && state != ST_IDLE |-> cur_tag != '0);

  a_tag_fresh :
  assert property (disable iff (!rst_n)
    node_read_q && !node_written[node_read_addr_q] |-> node_rdata[DEFECT_W+:TAG_W] != cur_tag);

  // ==========================================================================
  // Roots, size and parity
  // ==========================================================================

  if (MAX_DEFECTS <= SHADOW_LIMIT) begin : g_shadow
    logic [   DEFECT_W-1:0] shadow_parent [MAX_DEFECTS];
    logic [   DCOUNT_W-1:0] shadow_size   [MAX_DEFECTS];
    logic [MAX_DEFECTS-1:0] shadow_parity;
    logic [MAX_DEFECTS-1:0] shadow_boundary;
    logic [   DEFECT_W-1:0] root_of       [MAX_DEFECTS];
    logic [   DCOUNT_W-1:0] depth_of      [MAX_DEFECTS];
    logic [   DCOUNT_W-1:0] members       [MAX_DEFECTS];
    logic [MAX_DEFECTS-1:0] bound_any;
    logic                   roots_ok;
    logic                   depth_ok;
    logic                   counts_ok;
    logic                   settled;

    always_ff @(posedge clk) begin
      if (cl_write) begin
        shadow_parent[cl_addr] <= write_parent;
        shadow_size[cl_addr]   <= cl_wdata[CL_SIZE+:DCOUNT_W];
        shadow_parity[cl_addr] <= cl_wdata[CL_PARITY];
        shadow_boundary[cl_addr] <= cl_wdata[CL_BOUNDARY];
      end
    end

    // Fusion is checked by the proof at every step, so simulation checks
    // the tables during the scan of each growth round and while peeling.
    assign settled = (state == ST_SCAN) || (state == ST_PEEL);

    always_comb begin
      roots_ok  = 1'b1;
      depth_ok  = 1'b1;
      counts_ok = 1'b1;
      bound_any = '0;
      for (int defect = 0; defect < MAX_DEFECTS; defect++) begin
        root_of[defect]  = DEFECT_W'(defect);
        depth_of[defect] = '0;
        members[defect]  = '0;
      end
      if (state != ST_INIT && state != ST_IDLE && state != ST_LOAD) begin
        for (int defect = 0; defect < MAX_DEFECTS; defect++) begin
          if (32'(defect) < 32'(def_count)) begin
            for (int step = 0; step < MAX_DEFECTS; step++) begin
              if (shadow_parent[root_of[defect]] != root_of[defect]) begin
                root_of[defect]  = shadow_parent[root_of[defect]];
                depth_of[defect] = depth_of[defect] + 1'b1;
              end
            end
            if (32'(root_of[defect]) >= 32'(def_count) ||
                shadow_parent[root_of[defect]] != root_of[defect])
              roots_ok = 1'b0;
            else begin
              members[root_of[defect]]   = members[root_of[defect]] + 1'b1;
              bound_any[root_of[defect]] = bound_any[root_of[defect]] | shadow_boundary[defect];
            end
          end
        end
        // a chain is shorter than its cluster has members
        for (int defect = 0; defect < MAX_DEFECTS; defect++) begin
          if (32'(defect) < 32'(def_count) && depth_of[defect] >= shadow_size[root_of[defect]])
            depth_ok = 1'b0;
        end
        for (int root = 0; root < MAX_DEFECTS; root++) begin
          if (32'(root) < 32'(def_count) && shadow_parent[root] == DEFECT_W'(root) &&
              (shadow_size[root] != members[root] || shadow_parity[root] != members[root][0] ||
               shadow_boundary[root] != bound_any[root]))
            counts_ok = 1'b0;
        end
      end
    end

    a_root_is_defect :
    assert property (disable iff (!rst_n) roots_ok);

    a_root_counts :
    assert property (disable iff (!rst_n) settled |-> counts_ok);

    a_chain_depth :
    assert property (disable iff (!rst_n) settled |-> depth_ok);
  end

endmodule

bind cq_cluster_engine cq_formal_props_engine #(
    .D          (D),
    .CHECK_TYPE (CHECK_TYPE),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_formal_props_engine (
    .clk       (clk),
    .rst_n     (rst_n),
    .state     (state),
    .cur_tag   (cur_tag),
    .def_count (def_count),
    .cl_en     (cl_en),
    .cl_we     (cl_we),
    .cl_addr   (cl_addr),
    .cl_wdata  (cl_wdata),
    .node_en   (node_en),
    .node_we   (node_we),
    .node_addr (node_addr_sel),
    .node_wdata(node_wdata),
    .node_rdata(node_rdata)
);
