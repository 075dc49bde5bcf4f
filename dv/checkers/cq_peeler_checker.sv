// ============================================================================
// cq_peeler_checker.sv : peeler handshake, queue and forwarding assertions
// ============================================================================

module cq_peeler_checker #(
    parameter integer D           = 17,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic                   start,
    input logic                   busy,
    input logic                   done,
    input logic [      (D*D)-1:0] frame,
    input logic                   flip,
    input logic [((D*D-1)/2)-1:0] art_below,
    input logic [((D*D-1)/2)-1:0] art_above,
    input logic                   internal_error,
    input logic                   link_wr_en,
    input logic                   link_rd_en,

    input logic [$clog2(MAX_DEFECTS):0] num_defects,

    // one-port tables
    input logic                   state_rd_en,
    input logic                   state_wr_en,
    input logic                   toggle_rd_en,
    input logic                   toggle_wr_en,

    // defect tests of the forest
    input logic                               test_valid,
    input logic                               test_visited,
    input logic [$clog2(3*D*((D*D-1)/2))-1:0] test_addr,

    // breadth-first search
    input logic                               bfs_clear,
    input logic [  $clog2(3*D*((D*D-1)/2)):0] bfs_tail,
    input logic [  $clog2(3*D*((D*D-1)/2)):0] bfs_fill,
    input logic [                        3:0] bfs_queue_count,
    input logic [                        2:0] bfs_scan_count,
    input logic                               bfs_check_valid,
    input logic                               bfs_scan_check,
    input logic                               bfs_direct_check,
    input logic                               bfs_check_seen,
    input logic [$clog2(3*D*((D*D-1)/2))-1:0] bfs_check_addr,
    input logic                               bfs_push,

    // peel walk
    input logic                               walk_start,
    input logic                               walk_peel_valid,
    input logic [$clog2(3*D*((D*D-1)/2))-1:0] walk_peel_addr,
    input logic                               walk_peel_toggled,
    input logic                               walk_peel_toggle,
    input logic [$clog2(3*D*((D*D-1)/2))-1:0] walk_parent_addr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = NODE_ADDR_W + 1;
  localparam integer QUEUE_DEPTH = 8;
  localparam integer SCAN_DEPTH = 4;
  localparam integer RUN_LIMIT = 16 * NUM_NODES + 8 * MAX_DEFECTS + 1024;
  localparam integer BUDGET_NODE = 8;
  localparam integer BUDGET_DEFECT = 2;
  localparam integer BUDGET_BASE = 100;

  // ==========================================================================
  // Start and done
  // ==========================================================================

  logic        running;
  logic        holding;
  logic [31:0] run_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      holding    <= 1'b0;
      run_cycles <= '0;
    end else begin
      if (start) begin
        running    <= 1'b1;
        holding    <= 1'b0;
        run_cycles <= '0;
      end else if (done) begin
        running <= 1'b0;
        holding <= 1'b1;
      end else if (running) begin
        run_cycles <= run_cycles + 1;
      end
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> running);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);

  a_run_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> run_cycles < RUN_LIMIT);

  // cycle budget of the specification, with the visited nodes as cluster nodes
  a_cycle_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> run_cycles <= BUDGET_NODE * bfs_tail + BUDGET_DEFECT * num_defects + BUDGET_BASE);

  // results hold from done through the next start
  a_results_stable :
  assert property (@(posedge clk) disable iff (!rst_n) holding |-> $stable(
      frame
  ) && $stable(
      flip
  ) && $stable(
      art_below
  ) && $stable(
      art_above
  ) && $stable(
      internal_error
  ));

  // ==========================================================================
  // Link table and queue
  // ==========================================================================

  // The engine maps both link ports onto one one-port table.
  a_link_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(link_wr_en && link_rd_en));

  a_state_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(state_rd_en && state_wr_en));

  a_toggle_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(toggle_rd_en && toggle_wr_en));

  a_tail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bfs_tail <= COUNT_W'(NUM_NODES));

  a_fill_behind_tail :
  assert property (@(posedge clk) disable iff (!rst_n) bfs_fill <= bfs_tail);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bfs_queue_count <= 4'(QUEUE_DEPTH));

  a_scan_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bfs_scan_count <= 3'(SCAN_DEPTH));

  a_push_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bfs_push |-> bfs_tail < COUNT_W'(NUM_NODES));

  // ==========================================================================
  // Visited forwarding, against a shadow visited map
  // ==========================================================================

  logic [NUM_NODES-1:0] shadow_visited;

  always_ff @(posedge clk) begin
    if (!rst_n || bfs_clear) shadow_visited <= '0;
    else if (bfs_push) shadow_visited[bfs_check_addr] <= 1'b1;
  end

  // a root entering from the defect scan never meets a search check
  a_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(bfs_scan_check && bfs_direct_check));

  a_visited_forwarding :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfs_check_valid |-> bfs_check_seen == shadow_visited[bfs_check_addr]);

  a_test_forwarding :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_valid |-> test_visited == shadow_visited[test_addr]);

  // ==========================================================================
  // Mark forwarding, against a shadow toggle map
  // ==========================================================================

  logic [NUM_NODES-1:0] shadow_toggled;

  always_ff @(posedge clk) begin
    if (!rst_n || walk_start) shadow_toggled <= '0;
    else if (walk_peel_toggle)
      shadow_toggled[walk_parent_addr] <= !shadow_toggled[walk_parent_addr];
  end

  a_mark_forwarding :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_peel_valid |-> walk_peel_toggled == shadow_toggled[walk_peel_addr]);

endmodule
