// ============================================================================
// cq_engine_checker.sv : cluster engine handshake and table assertions
// ============================================================================

module cq_engine_checker #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input logic clk,
    input logic rst_n,

    // descriptor and defect stream
    input logic        desc_valid,
    input logic        desc_ready,
    input logic        desc_type,
    input logic [15:0] desc_seq,
    input logic [ 4:0] desc_reason,
    input logic        def_valid,
    input logic        def_ready,
    input logic [31:0] def_beat,

    // result and artificial defects
    input logic                 res_valid,
    input logic                 res_ready,
    input logic [         15:0] res_seq,
    input logic [          4:0] res_reason,
    input logic [      D*D-1:0] res_frame,
    input logic                 res_flip,
    input logic                 art_valid,
    input logic                 art_ready,
    input logic [         15:0] art_seq,
    input logic                 art_invalid,
    input logic [(D*D-1)/2-1:0] art_below,
    input logic [(D*D-1)/2-1:0] art_above,

    // phases
    input logic in_scrub,
    input logic in_load,
    input logic in_root_walk,
    input logic edge_req,
    input logic edge_grow,
    input logic edge_clear,
    input logic peel_busy,
    input logic in_peel,
    input logic peel_link_rd_en,
    input logic peel_link_wr_en,
    input logic ol_re,
    input logic ol_read_half,
    input logic ol_we,
    input logic ol_write_half,

    // cluster table
    input logic        cl_en,
    input logic        cl_we,
    input logic [31:0] cl_addr,
    input logic [31:0] cl_write_size,
    input logic        cl_write_parity,
    input logic [31:0] def_count,
    input logic        root_found,
    input logic [31:0] walk_cur,
    input logic        scan_take,
    input logic        scan_live,
    input logic [31:0] next_len,
    input logic [31:0] fusion_len,

    // node table
    input logic        node_en,
    input logic        node_we,
    input logic [31:0] node_addr,
    input logic [ 7:0] node_wtag,
    input logic [ 7:0] node_rtag,
    input logic [ 7:0] cur_tag,

    // edge banks, through the support pipeline
    input logic        edge_rsp_valid,
    input logic [ 5:0] edge_rsp_exists,
    input logic [47:0] edge_rsp_tags,
    input logic [ 5:0] edge_read,
    input logic [ 5:0] edge_write,
    input logic [77:0] edge_addr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      {desc_type, desc_seq, desc_reason}
  ));

  // The end beat carries no defect, so only its end flag must hold
  a_def_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      def_valid && !def_ready |=> def_valid && $stable(
      def_beat[31]
  ) && (def_beat[31] || $stable(
      def_beat
  )));

  a_res_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      {res_seq, res_reason, res_frame, res_flip}
  ));

  a_art_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      art_valid && !art_ready |=> art_valid &&
      $stable(
      {art_seq, art_invalid, art_below, art_above}
  ));

  a_res_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && (res_reason != '0) |-> (res_frame == '0) && !res_flip);

  a_art_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      art_valid && art_invalid |-> (art_below == '0) && (art_above == '0));

  // ==========================================================================
  // Scrub isolation
  // ==========================================================================

  a_scrub_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_scrub |-> !def_ready && !edge_req && !peel_busy && !cl_en);

  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) edge_clear |-> !edge_req);

  // ==========================================================================
  // One access per cycle on every one-port table
  // ==========================================================================
  // A grow request writes the banks back in the next cycle, so no request of
  // either kind may follow it there.

  a_grow_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_req && edge_grow |=> !(edge_req && edge_grow));

  a_grow_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) edge_req && edge_grow |=> !edge_req);

  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (edge_read & edge_write) == '0);

  a_peel_link_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_peel |-> !(peel_link_rd_en && peel_link_wr_en));

  a_odd_list_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      ol_re && ol_we |-> ol_read_half != ol_write_half);

  // ==========================================================================
  // Cluster table
  // ==========================================================================

  a_cluster_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) cl_en && !in_load |-> cl_addr < def_count);

  a_root_is_defect :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_root_walk && root_found |-> walk_cur < def_count);

  // Size counts defects and parity is their XOR, so the two agree
  a_size_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_en && cl_we && !in_load |-> (cl_write_size != 0) && (cl_write_size <= def_count) &&
      (cl_write_parity == cl_write_size[0]));

  // An odd cluster always keeps a frontier, or growth would not end
  a_odd_has_frontier :
  assert property (@(posedge clk) disable iff (!rst_n) scan_take |-> scan_live);

  // The next odd list holds the scanned roots and the union winners, and the
  // fusion list one entry per frontier node, so neither can fill
  a_odd_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) next_len < 2 * MAX_DEFECTS);

  a_fusion_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) fusion_len <= NUM_NODES);

  // Union by size bounds the parent walk by the index width
  logic [7:0] walk_steps;

  always_ff @(posedge clk) begin
    if (!rst_n || !in_root_walk || root_found) walk_steps <= '0;
    else walk_steps <= walk_steps + 8'd1;
  end

  localparam logic [7:0] WALK_LIMIT = 8'(DEFECT_W + 1);

  a_walk_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) walk_steps <= WALK_LIMIT);

  // ==========================================================================
  // Node table tags
  // ==========================================================================
  // A read that returns the current tag must hit an entry written in this
  // window, so no stale entry carries the tag of a new window.

  logic [NUM_NODES-1:0] written;
  logic                 read_pending;
  logic [         31:0] read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written      <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= node_en && !node_we;
      if (node_en && !node_we) read_addr <= node_addr;
      if (desc_valid && desc_ready) written <= '0;
      else if (node_en && node_we && (node_wtag == cur_tag) && (node_addr < NUM_NODES))
        written[node_addr] <= 1'b1;
    end
  end

  a_tag_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pending && (node_rtag == cur_tag) |-> written[read_addr]);

  // Same rule for the edge banks, at the address each response was read from
  localparam integer BANK_ADDR_W = 13;
  localparam integer BANK_DEPTH = 1 << BANK_ADDR_W;

  logic [BANK_DEPTH-1:0] bank_written[6];
  logic [5:0] bank_fresh;

  always_ff @(posedge clk) begin
    if (!rst_n || (desc_valid && desc_ready)) begin
      for (int bank = 0; bank < 6; bank++) bank_written[bank] <= '0;
    end else begin
      for (int bank = 0; bank < 6; bank++) begin
        if (edge_write[bank]) bank_written[bank][edge_addr[bank*BANK_ADDR_W+:BANK_ADDR_W]] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < 6; bank++) begin
      bank_fresh[bank] = !edge_rsp_exists[bank] ||
          (edge_rsp_tags[bank*8+:8] != cur_tag) ||
          bank_written[bank][edge_addr[bank*BANK_ADDR_W+:BANK_ADDR_W]];
    end
  end

  a_edge_tag_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) edge_rsp_valid |-> &bank_fresh);

  a_tag_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) cur_tag != 8'd0);

  // ==========================================================================
  // Cycle budget
  // ==========================================================================
  // Cycles from the descriptor to the peel start, printed with
  // +engine_budget for the budget of the specification.

  logic [31:0] window_cycles;
  logic [15:0] window_seq;
  logic        in_peel_q;

  always_ff @(posedge clk) begin
    in_peel_q <= rst_n && in_peel;
    if (desc_valid && desc_ready) begin
      window_cycles <= '0;
      window_seq    <= desc_seq;
    end else begin
      window_cycles <= window_cycles + 32'd1;
    end
    if (rst_n && in_peel && !in_peel_q && $test$plusargs("engine_budget"))
      $display("engine budget: seq %0d cycles %0d", window_seq, window_cycles);
  end

endmodule
