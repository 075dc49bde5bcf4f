// ============================================================================
// cq_formal_engine.sv : union-find table invariants proof harness
// ============================================================================

// The obs_* inputs are tied to nets inside the engine by the proof script,
// after flattening, because the front end takes no hierarchical names. The
// free_* inputs drive the nets of the free peeler outputs in the same way.
module cq_formal_engine #(
    parameter integer D             = 3,
    parameter integer CHECK_TYPE    = 0,
    parameter integer MAX_DEFECTS   = 8,
    parameter integer RING_SLOTS    = 4,
    parameter integer PROOF_ROUNDS  = 3 * D,
    parameter integer PROOF_DEFECTS = MAX_DEFECTS + 1
) (
    clk,
    rst_n,
    desc_valid,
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
    def_round,
    def_stab,
    def_end,
    res_ready,
    art_ready,
    obs_state,
    obs_cur_tag,
    obs_def_count,
    obs_cl_en,
    obs_cl_we,
    obs_cl_addr,
    obs_cl_wdata,
    obs_node_en,
    obs_node_we,
    obs_node_addr,
    obs_node_wdata,
    obs_node_rdata,
    free_busy,
    free_done,
    free_cl_en,
    free_cl_addr,
    free_edge_en,
    free_edge_node,
    free_link_we,
    free_link_waddr,
    free_link_wdata,
    free_link_re,
    free_link_raddr
);

  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"

  // verilog_format: off
  input                      clk;
  input                      rst_n;
  input                      desc_valid;
  input                      desc_type;
  input        [SEQ_W-1:0]   desc_seq;
  input        [SEGIDX_W-1:0] desc_index;
  input        [WROUND_W-1:0] desc_rounds;
  input                      desc_open_below;
  input                      desc_open_above;
  input        [WROUND_W-1:0] desc_core_first;
  input        [WROUND_W-1:0] desc_core_last;
  input        [WEIGHT_W-1:0] desc_ws;
  input        [WEIGHT_W-1:0] desc_wt;
  input                      desc_last;
  input        [REASON_W-1:0] desc_reason;
  input                      def_valid;
  input        [WROUND_W-1:0] def_round;
  input        [STAB_W-1:0]   def_stab;
  input                      def_end;
  input                      res_ready;
  input                      art_ready;
  input              [4:0]   obs_state;
  input        [TAG_W-1:0]   obs_cur_tag;
  input        [DCOUNT_W-1:0] obs_def_count;
  input                      obs_cl_en;
  input                      obs_cl_we;
  input        [DEFECT_W-1:0] obs_cl_addr;
  input        [CL_W-1:0]    obs_cl_wdata;
  input                      obs_node_en;
  input                      obs_node_we;
  input     [NODE_ADDR_W-1:0] obs_node_addr;
  input    [NODE_ENTRY_W-1:0] obs_node_wdata;
  input    [NODE_ENTRY_W-1:0] obs_node_rdata;
  input                      free_busy;
  input                      free_done;
  input                      free_cl_en;
  input       [DEFECT_W-1:0] free_cl_addr;
  input                      free_edge_en;
  input         [NODE_W-1:0] free_edge_node;
  input                      free_link_we;
  input    [NODE_ADDR_W-1:0] free_link_waddr;
  input         [NODE_W-1:0] free_link_wdata;
  input                      free_link_re;
  input    [NODE_ADDR_W-1:0] free_link_raddr;
  // verilog_format: on

  localparam [4:0] ST_INIT = 5'd0;
  localparam [4:0] ST_IDLE = 5'd1;
  localparam [4:0] ST_LOAD = 5'd4;
  localparam [4:0] ST_SCAN = 5'd5;
  localparam [4:0] ST_PEEL = 5'd7;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  wire                  desc_ready;
  wire                  def_ready;
  wire                  res_valid;
  wire [     SEQ_W-1:0] res_seq;
  wire [  SEGIDX_W-1:0] res_index;
  wire                  res_type;
  wire                  res_last;
  wire [NUM_QUBITS-1:0] res_frame;
  wire                  res_flip;
  wire [  REASON_W-1:0] res_reason;
  wire                  art_valid;
  wire [     SEQ_W-1:0] art_seq;
  wire                  art_invalid;
  wire [ NUM_STABS-1:0] art_below;
  wire [ NUM_STABS-1:0] art_above;
  wire                  busy;
  wire                  overflow_event;
  wire                  internal_event;

  cq_cluster_engine #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc_type      (desc_type),
      .desc_seq       (desc_seq),
      .desc_index     (desc_index),
      .desc_rounds    (desc_rounds),
      .desc_open_below(desc_open_below),
      .desc_open_above(desc_open_above),
      .desc_core_first(desc_core_first),
      .desc_core_last (desc_core_last),
      .desc_ws        (desc_ws),
      .desc_wt        (desc_wt),
      .desc_last      (desc_last),
      .desc_reason    (desc_reason),
      .def_valid      (def_valid),
      .def_ready      (def_ready),
      .def_round      (def_round),
      .def_stab       (def_stab),
      .def_end        (def_end),
      .res_valid      (res_valid),
      .res_ready      (res_ready),
      .res_seq        (res_seq),
      .res_index      (res_index),
      .res_type       (res_type),
      .res_last       (res_last),
      .res_frame      (res_frame),
      .res_flip       (res_flip),
      .res_reason     (res_reason),
      .art_valid      (art_valid),
      .art_ready      (art_ready),
      .art_seq        (art_seq),
      .art_invalid    (art_invalid),
      .art_below      (art_below),
      .art_above      (art_above),
      .busy           (busy),
      .overflow_event (overflow_event),
      .internal_event (internal_event)
  );

  // ==========================================================================
  // Dispatcher side rules
  // ==========================================================================

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  reg                 loading;
  reg                 any_defect;
  reg  [  DCOUNT_W:0] sent;
  reg  [  NODE_W-1:0] last_node;
  reg  [WROUND_W-1:0] rounds_q;
  reg                 desc_wait_q;
  reg                 def_wait_q;
  reg  [    NODE_W:0] def_beat_q;
  wire [  NODE_W-1:0] def_node = {def_round, def_stab};

  always @(*) begin
    if (!started) assume (!rst_n);

    // a consistent descriptor, held until taken
    if (desc_valid) begin
      assume (rst_n && !loading);
      assume (desc_rounds >= 1 && desc_rounds <= PROOF_ROUNDS);
      assume (desc_core_first <= desc_core_last && desc_core_last < desc_rounds);
      assume (desc_ws >= 1 && desc_ws <= 4 && desc_wt >= 1 && desc_wt <= 4);
    end
    if (rst_n && desc_wait_q) assume (desc_valid);

    // defects in ascending (round, stabilizer) order inside the window,
    // then the end beat; each beat held until taken
    if (def_valid) begin
      assume (rst_n && loading);
      if (!def_end) begin
        assume (def_round < rounds_q && def_stab < NUM_STABS);
        if (any_defect) assume (def_node > last_node);
        assume (sent < PROOF_DEFECTS);
      end
    end
    if (rst_n && def_wait_q) assume (def_valid && {def_end, def_node} == def_beat_q);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      loading     <= 1'b0;
      any_defect  <= 1'b0;
      desc_wait_q <= 1'b0;
      def_wait_q  <= 1'b0;
    end else begin
      desc_wait_q <= desc_valid && !desc_ready;
      def_wait_q  <= def_valid && !def_ready;
      if (desc_valid && desc_ready) begin
        loading    <= 1'b1;
        any_defect <= 1'b0;
        sent       <= {(DCOUNT_W + 1) {1'b0}};
        rounds_q   <= desc_rounds;
      end
      if (def_valid && def_ready) begin
        if (def_end) loading <= 1'b0;
        else begin
          any_defect <= 1'b1;
          last_node  <= def_node;
          sent       <= sent + 1'b1;
        end
      end
    end
    def_beat_q <= {def_end, def_node};
  end

  // ==========================================================================
  // Shadow of the cluster and node tables
  // ==========================================================================

  // flat vectors, so that the pointer chase below reads registers
  reg  [MAX_DEFECTS*DEFECT_W-1:0] shadow_parent;
  reg  [MAX_DEFECTS*DCOUNT_W-1:0] shadow_size;
  reg  [         MAX_DEFECTS-1:0] shadow_parity;
  reg  [           NUM_NODES-1:0] node_written;
  reg  [           NUM_NODES-1:0] node_known;
  reg  [     NUM_NODES*TAG_W-1:0] node_tag;
  reg  [               TAG_W-1:0] tag_q;
  reg                             node_read_q;
  reg  [         NODE_ADDR_W-1:0] node_read_addr_q;

  wire                            cl_write = obs_cl_en && obs_cl_we;
  wire                            node_write = obs_node_en && obs_node_we;

  always @(posedge clk) begin
    if (cl_write) begin
      shadow_parent[obs_cl_addr*DEFECT_W+:DEFECT_W] <= obs_cl_wdata[CL_PARENT+:DEFECT_W];
      shadow_size[obs_cl_addr*DCOUNT_W+:DCOUNT_W] <= obs_cl_wdata[CL_SIZE+:DCOUNT_W];
      shadow_parity[obs_cl_addr] <= obs_cl_wdata[CL_PARITY];
    end
    // a window owns the tag from the cycle the counter moves on
    tag_q <= obs_cur_tag;
    if (!rst_n || tag_q != obs_cur_tag) node_written <= {NUM_NODES{1'b0}};
    else if (node_write) node_written[obs_node_addr] <= 1'b1;
    if (!rst_n) node_known <= {NUM_NODES{1'b0}};
    else if (node_write) node_known[obs_node_addr] <= 1'b1;
    if (node_write) node_tag[obs_node_addr*TAG_W+:TAG_W] <= obs_node_wdata[DEFECT_W+:TAG_W];
    node_read_q      <= rst_n && obs_node_en && !obs_node_we;
    node_read_addr_q <= obs_node_addr;
  end

  // root of every defect and member counts, by pointer chasing
  reg [DEFECT_W-1:0] root_of[0:MAX_DEFECTS-1];
  reg [DCOUNT_W-1:0] members[0:MAX_DEFECTS-1];
  always @(*) begin : b_roots
    integer defect;
    integer step;
    integer root;

    for (defect = 0; defect < MAX_DEFECTS; defect = defect + 1) begin
      root_of[defect] = defect;
      for (step = 0; step < MAX_DEFECTS; step = step + 1) begin
        root_of[defect] = shadow_parent[root_of[defect]*DEFECT_W+:DEFECT_W];
      end
    end
    for (root = 0; root < MAX_DEFECTS; root = root + 1) begin
      members[root] = {DCOUNT_W{1'b0}};
      for (defect = 0; defect < MAX_DEFECTS; defect = defect + 1) begin
        if (defect < obs_def_count && root_of[defect] == root) members[root] = members[root] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Table invariants
  // ==========================================================================

  wire settled = (obs_state == ST_SCAN) || (obs_state == ST_PEEL);
  wire [DEFECT_W-1:0] write_parent = obs_cl_wdata[CL_PARENT+:DEFECT_W];

  always @(posedge clk) begin : b_checks
    integer defect;
    integer root;
    integer node;

    if (rst_n && started) begin
      // entries and parent pointers name loaded defects only
      if (cl_write) begin
        if (obs_state == ST_LOAD) begin
          assert (obs_cl_addr == obs_def_count && write_parent == obs_cl_addr);
        end else begin
          assert (obs_cl_addr < obs_def_count);
          assert (write_parent < obs_def_count);
        end
      end

      // every loaded defect reaches a root that is a loaded defect
      for (defect = 0; defect < MAX_DEFECTS; defect = defect + 1) begin
        if (defect < obs_def_count && obs_state != ST_LOAD && obs_state != ST_IDLE) begin
          assert (root_of[defect] < obs_def_count);
          assert (shadow_parent[root_of[defect]*DEFECT_W+:DEFECT_W] == root_of[defect]);
        end
      end

      // size and parity of a root are those of its members
      if (settled) begin
        for (root = 0; root < MAX_DEFECTS; root = root + 1) begin
          if (root < obs_def_count && shadow_parent[root*DEFECT_W+:DEFECT_W] == root) begin
            assert (shadow_size[root*DCOUNT_W+:DCOUNT_W] == members[root]);
            assert (shadow_parity[root] == members[root][0]);
          end
        end
      end

      // an entry not yet written in this window never carries its tag
      if (obs_state != ST_INIT && obs_state != ST_IDLE) assert (obs_cur_tag != {TAG_W{1'b0}});
      if (node_read_q && !node_written[node_read_addr_q]) begin
        assert (obs_node_rdata[DEFECT_W+:TAG_W] != obs_cur_tag);
      end
      for (node = 0; node < NUM_NODES; node = node + 1) begin
        if (node_known[node] && !node_written[node])
          assert (node_tag[node*TAG_W+:TAG_W] != obs_cur_tag);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && started) begin
      cover (obs_state == ST_SCAN && obs_def_count == 3);
      cover (obs_state == ST_LOAD && node_write && node_known == {NUM_NODES{1'b1}});
    end
  end

endmodule
