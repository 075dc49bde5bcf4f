// ============================================================================
// cq_osd_order_checker.sv : OSD order and row map invariants
// ============================================================================

module cq_osd_order_checker #(
    parameter int W     = 12,
    parameter int K_MAX = 128,
    parameter int R_MAX = 256,
    parameter int E_MAX = 256
) (
    clk,
    rst_n,
    start,
    done,
    fill_valid,
    fill_row,
    fill_row_valid,
    fill_row_new,
    stop_reason,
    candidates,
    rows_used,
    examined
);

  localparam int KW = $clog2(K_MAX);
  localparam int ROWW = $clog2(R_MAX);
  localparam int ORDER_BOUND = W + E_MAX + 16;

  // verilog_format: off
  input logic              clk;
  input logic              rst_n;
  input logic              start;
  input logic              done;
  input logic              fill_valid;
  input logic [3*ROWW-1:0] fill_row;
  input logic [       2:0] fill_row_valid;
  input logic [       2:0] fill_row_new;
  input logic [       1:0] stop_reason;
  input logic [      KW:0] candidates;
  input logic [    ROWW:0] rows_used;
  input logic [    KW+1:0] examined;
  // verilog_format: on

  // ==========================================================================
  // Tracking
  // ==========================================================================
  // Rows handed out on the fill port are counted, so that every new row
  // must be the next free one and every old row one already handed out.

  logic        busy;
  logic        closing;
  logic [31:0] cycles;
  logic [31:0] fills;
  logic [31:0] rows;
  logic        rows_ordered;
  logic [31:0] fresh;

  always_comb begin
    rows_ordered = 1'b1;
    fresh        = 0;
    for (int e = 0; e < 3; e++) begin
      if (fill_row_valid[e]) begin
        if (fill_row_new[e]) begin
          if (32'(fill_row[e*ROWW+:ROWW]) != rows + fresh) rows_ordered = 1'b0;
          fresh = fresh + 1;
        end else if (32'(fill_row[e*ROWW+:ROWW]) >= rows) begin
          rows_ordered = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy    <= 1'b0;
      closing <= 1'b0;
      cycles  <= '0;
      fills   <= '0;
      rows    <= '0;
    end else if (start) begin
      busy    <= 1'b1;
      closing <= 1'b0;
      cycles  <= 1;
      fills   <= '0;
      rows    <= '0;
    end else begin
      if (busy) cycles <= cycles + 1;
      if (done) busy <= 1'b0;
      if (fill_valid) begin
        fills <= fills + 1;
        rows  <= rows + fresh;
      end
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // Each invariant is one Boolean expression, checked every cycle out of
  // reset, so that a proof can take it as an immediate assertion.

  logic inv_candidates_bound;
  logic inv_rows_bound;
  logic inv_examined_bound;
  logic inv_fill_window;
  logic inv_fill_entries;
  logic inv_fill_rows;
  logic inv_rows_count;
  logic inv_candidates_count;
  logic inv_stop_reason;
  logic inv_order_bound;

  assign inv_candidates_bound = candidates <= K_MAX;
  assign inv_rows_bound = rows_used <= R_MAX;
  assign inv_examined_bound = examined <= E_MAX;
  assign inv_fill_window = !fill_valid || (busy && !start);
  assign inv_fill_entries     = !fill_valid || (fill_row_valid[0] &&
                                                (!fill_row_valid[2] || fill_row_valid[1]));
  assign inv_fill_rows = !fill_valid || rows_ordered;
  assign inv_rows_count = !done || 32'(rows_used) == rows;
  assign inv_candidates_count = !done || 32'(candidates) == fills;
  assign inv_stop_reason      = !done ||
      (stop_reason == 2'd1 && candidates == K_MAX) ||
      (stop_reason == 2'd2 && candidates < K_MAX && examined == E_MAX) ||
      (stop_reason == 2'd0 && candidates < K_MAX && examined < E_MAX);
  assign inv_order_bound = !busy || cycles <= ORDER_BOUND;

`ifdef CQ_OSD_FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (inv_candidates_bound);
      assert (inv_rows_bound);
      assert (inv_examined_bound);
      assert (inv_fill_window);
      assert (inv_fill_entries);
      assert (inv_fill_rows);
      assert (inv_rows_count);
      assert (inv_candidates_count);
      assert (inv_stop_reason);
      assert (inv_order_bound);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_candidates_bound :
  assert property (inv_candidates_bound)
  else $error("more than K_MAX candidates");

  a_rows_bound :
  assert property (inv_rows_bound)
  else $error("more than R_MAX rows in use");

  a_examined_bound :
  assert property (inv_examined_bound)
  else $error("more than E_MAX variables examined");

  a_fill_window :
  assert property (inv_fill_window)
  else $error("fill outside start to done");

  a_fill_entries :
  assert property (inv_fill_entries)
  else $error("fill entries not packed from entry 0");

  a_fill_rows :
  assert property (inv_fill_rows)
  else $error("fill row neither the next free row nor a row in use");

  a_rows_count :
  assert property (inv_rows_count)
  else $error("rows in use differ from the new rows filled");

  a_candidates_count :
  assert property (inv_candidates_count)
  else $error("candidate count differs from the fills");

  a_stop_reason :
  assert property (inv_stop_reason)
  else $error("stop reason does not match the counts");

  a_order_bound :
  assert property (inv_order_bound)
  else $error("order over W + E_MAX + 16 cycles");
`endif

endmodule
