// ============================================================================
// cq_osd_elim_checker.sv : OSD elimination array invariants
// ============================================================================

module cq_osd_elim_checker #(
    parameter int K_MAX = 128,
    parameter int R_MAX = 256
) (
    clk,
    rst_n,
    clear,
    fill_valid,
    fill_row,
    fill_row_valid,
    fill_row_new,
    start,
    candidates,
    done,
    sol_start,
    sol_valid,
    sol_done,
    update,
    found,
    select,
    head,
    eliminate,
    pivot_head,
    pivot,
    used,
    column
);

  localparam int KW = $clog2(K_MAX);
  localparam int ROWW = $clog2(R_MAX);
  localparam int ELIM_BOUND = 2 * K_MAX + 8;
  localparam int SOL_BOUND = K_MAX + 8;

  // verilog_format: off
  input logic              clk;
  input logic              rst_n;
  input logic              clear;
  input logic              fill_valid;
  input logic [3*ROWW-1:0] fill_row;
  input logic [       2:0] fill_row_valid;
  input logic [       2:0] fill_row_new;
  input logic              start;
  input logic [      KW:0] candidates;
  input logic              done;
  input logic              sol_start;
  input logic              sol_valid;
  input logic              sol_done;
  input logic              update;
  input logic              found;
  input logic [R_MAX-1:0]  select;
  input logic [R_MAX-1:0]  head;
  input logic [R_MAX-1:0]  eliminate;
  input logic              pivot_head;
  input logic [R_MAX-1:0]  pivot;
  input logic [R_MAX-1:0]  used;
  input logic [  KW-1:0]   column;
  // verilog_format: on

  // ==========================================================================
  // Tracking
  // ==========================================================================
  // Fills are counted from clear, and the pivot columns of a run are kept
  // as a bit map to show that no column gets two pivot rows.

  logic             filling;
  logic             running;
  logic             streaming;
  logic [     31:0] fills;
  logic [     31:0] rows;
  logic [     31:0] run_cycles;
  logic [     31:0] sol_cycles;
  logic [     31:0] steps;
  logic [K_MAX-1:0] pivot_columns;

  logic [      1:0] fill_new_count;
  logic             fill_old_known;
  logic [R_MAX-1:0] open_rows;
  logic [R_MAX-1:0] head_after;
  logic [     31:0] first_column;

  always_comb begin
    fill_new_count = '0;
    fill_old_known = 1'b1;
    for (int e = 0; e < 3; e++) begin
      if (fill_row_valid[e] && fill_row_new[e]) fill_new_count = fill_new_count + 1'b1;
      if (fill_row_valid[e] && !fill_row_new[e] && 32'(fill_row[e*ROWW+:ROWW]) >= rows)
        fill_old_known = 1'b0;
    end
  end

  assign open_rows    = head & ~pivot;
  assign head_after   = head ^ (eliminate & {R_MAX{pivot_head}});
  assign first_column = 32'(K_MAX) - 32'(candidates);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling       <= 1'b0;
      running       <= 1'b0;
      streaming     <= 1'b0;
      fills         <= '0;
      rows          <= '0;
      run_cycles    <= '0;
      sol_cycles    <= '0;
      steps         <= '0;
      pivot_columns <= '0;
    end else begin
      if (clear) begin
        filling       <= 1'b1;
        fills         <= '0;
        rows          <= '0;
        pivot_columns <= '0;
      end else if (fill_valid) begin
        fills <= fills + 1;
        rows  <= rows + 32'(fill_new_count);
      end
      if (start) begin
        filling    <= 1'b0;
        running    <= 1'b1;
        run_cycles <= 1;
        steps      <= '0;
      end else if (running) begin
        run_cycles <= run_cycles + 1;
        if (done) running <= 1'b0;
      end
      if (update) begin
        steps <= steps + 1;
        if (found) pivot_columns[column] <= 1'b1;
      end
      if (sol_start) begin
        streaming  <= 1'b1;
        sol_cycles <= 1;
      end else if (streaming) begin
        sol_cycles <= sol_cycles + 1;
        if (sol_done) streaming <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // Each invariant is one Boolean expression, checked every cycle out of
  // reset, so that a proof can take it as an immediate assertion.

  logic inv_fill_window;
  logic inv_rows_bound;
  logic inv_fill_rows_known;
  logic inv_candidates_bound;
  logic inv_candidates_count;
  logic inv_select_onehot;
  logic inv_pivot_open;
  logic inv_pivot_lowest;
  logic inv_no_pivot;
  logic inv_pivot_unique;
  logic inv_pivot_filled;
  logic inv_column_cleared;
  logic inv_used_rows;
  logic inv_elim_bound;
  logic inv_sol_bound;
  logic inv_sol_inside;

  assign inv_fill_window      = !fill_valid || (filling && !clear);
  assign inv_rows_bound       = rows <= R_MAX;
  assign inv_fill_rows_known  = !fill_valid || fill_old_known;
  assign inv_candidates_bound = fills <= K_MAX;
  assign inv_candidates_count = !start || 32'(candidates) == fills;
  assign inv_select_onehot    = !update || (select & (select - 1'b1)) == '0;
  assign inv_pivot_open       = !(update && found) || (select & open_rows) == select;
  assign inv_pivot_lowest     = !(update && found) || (open_rows & (select - 1'b1)) == '0;
  assign inv_no_pivot         = !(update && !found) || open_rows == '0;
  assign inv_pivot_unique     = !(update && found) || !pivot_columns[column];
  assign inv_pivot_filled     = !(update && found) || steps >= first_column;
  assign inv_column_cleared   = !(update && found) || (pivot_head && (head_after & ~select) == '0);
  assign inv_used_rows        = !(running && !update) || (pivot & ~used) == '0;
  assign inv_elim_bound       = !running || run_cycles <= ELIM_BOUND;
  assign inv_sol_bound        = !streaming || sol_cycles <= SOL_BOUND;
  assign inv_sol_inside       = !(sol_valid || sol_done) || streaming;

`ifdef CQ_OSD_FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (inv_fill_window);
      assert (inv_rows_bound);
      assert (inv_fill_rows_known);
      assert (inv_candidates_bound);
      assert (inv_candidates_count);
      assert (inv_select_onehot);
      assert (inv_pivot_open);
      assert (inv_pivot_lowest);
      assert (inv_no_pivot);
      assert (inv_pivot_unique);
      assert (inv_pivot_filled);
      assert (inv_column_cleared);
      assert (inv_used_rows);
      assert (inv_elim_bound);
      assert (inv_sol_bound);
      assert (inv_sol_inside);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_fill_window :
  assert property (inv_fill_window)
  else $error("fill outside clear to start");

  a_rows_bound :
  assert property (inv_rows_bound)
  else $error("more than R_MAX rows in use");

  a_fill_rows_known :
  assert property (inv_fill_rows_known)
  else $error("fill names an old row that is not in use");

  a_candidates_bound :
  assert property (inv_candidates_bound)
  else $error("more than K_MAX candidates filled");

  a_candidates_count :
  assert property (inv_candidates_count)
  else $error("candidate count at start differs from the fills");

  a_select_onehot :
  assert property (inv_select_onehot)
  else $error("more than one pivot row selected");

  a_pivot_open :
  assert property (inv_pivot_open)
  else $error("pivot row is already a pivot or has a zero in the column");

  a_pivot_lowest :
  assert property (inv_pivot_lowest)
  else $error("pivot row is not the lowest open row");

  a_no_pivot :
  assert property (inv_no_pivot)
  else $error("column without pivot has an open row with a one");

  a_pivot_unique :
  assert property (inv_pivot_unique)
  else $error("two pivot rows for one candidate");

  a_pivot_filled :
  assert property (inv_pivot_filled)
  else $error("pivot found in an empty leading column");

  a_column_cleared :
  assert property (inv_column_cleared)
  else $error("examined column not cleared outside the pivot row");

  a_used_rows :
  assert property (inv_used_rows)
  else $error("pivot on a row not in use");

  a_elim_bound :
  assert property (inv_elim_bound)
  else $error("eliminate over 2*K_MAX + 8 cycles");

  a_sol_bound :
  assert property (inv_sol_bound)
  else $error("solution over K_MAX + 8 cycles");

  a_sol_inside :
  assert property (inv_sol_inside)
  else $error("solution output outside sol_start to sol_done");
`endif

endmodule
