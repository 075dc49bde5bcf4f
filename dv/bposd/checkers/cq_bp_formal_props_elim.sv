// ============================================================================
// cq_bp_formal_props_elim.sv : elimination properties of the formal proof
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bp_formal_props_elim #(
    parameter int K_MAX = 128,
    parameter int R_MAX = 256
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            clear,
    input logic                            fill_valid,
    input logic [3*`CQ_BP_ROWW(R_MAX)-1:0] fill_row,
    input logic [                     2:0] fill_row_valid,
    input logic [                     2:0] fill_row_new,
    input logic [                     2:0] fill_row_syn,
    input logic                            start,
    input logic [      `CQ_BP_KW(K_MAX):0] candidates,
    input logic                            done,
    input logic                            consistent,
    input logic                            sol_start,
    input logic                            sol_valid,
    input logic [    `CQ_BP_KW(K_MAX)-1:0] sol_column,
    input logic                            sol_done
);

  // verilog_format: off
  localparam int ROWW     = `CQ_BP_ROWW(R_MAX);
  localparam int ELIM_MAX = 2 * K_MAX + 8;
  localparam int SOL_MAX  = K_MAX + 8;

  typedef enum logic [2:0] {
    P_IDLE,
    P_FILL,
    P_ELIM,
    P_DONE,
    P_SOL
  } phase_t;
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Phase
  // ==========================================================================

  phase_t phase;
  logic   result;
  int     cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase  <= P_IDLE;
      result <= 1'b0;
      cycles <= 0;
    end else begin
      cycles <= cycles + 1;
      case (phase)
        P_ELIM: begin
          if (done) begin
            phase  <= P_DONE;
            result <= consistent;
          end
        end
        P_SOL: begin
          if (sol_done) phase <= P_DONE;
        end
        default: begin
          if (clear) phase <= P_FILL;
          else if (start) phase <= P_ELIM;
          else if (sol_start) phase <= P_SOL;
          if (start || sol_start) cycles <= 1;
          if (sol_start) result <= 1'b0;
        end
      endcase
    end
  end

  // ==========================================================================
  // Shadow of the original system
  // ==========================================================================

  logic [R_MAX-1:0] column      [K_MAX];
  logic [R_MAX-1:0] syndrome;
  int               count;
  int               rows;
  logic [R_MAX-1:0] fill_column;
  int               fill_new;

  always_comb begin
    fill_column = '0;
    fill_new    = 0;
    for (int entry = 0; entry < 3; entry++) begin
      if (fill_row_valid[entry]) begin
        fill_column[fill_row[entry*ROWW+:ROWW]] = 1'b1;
        if (fill_row_new[entry]) fill_new++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count    <= 0;
      rows     <= 0;
      syndrome <= '0;
      for (int k = 0; k < K_MAX; k++) column[k] <= '0;
    end else if (fill_valid) begin
      if (count < K_MAX) column[count] <= fill_column;
      count <= count + 1;
      rows  <= rows + fill_new;
      for (int entry = 0; entry < 3; entry++) begin
        if (fill_row_valid[entry] && fill_row_new[entry])
          syndrome[fill_row[entry*ROWW+:ROWW]] <= fill_row_syn[entry];
      end
    end
  end

  // ==========================================================================
  // Reference elimination
  // ==========================================================================
  // Taken at start from the shadow. A column is a pivot column when it is
  // independent of the columns before it, and the system is solvable when
  // the syndrome reduces to zero over the pivot columns.

  logic [K_MAX-1:0] ref_pivot;
  logic             ref_solvable;

  always_ff @(posedge clk) begin
    logic [R_MAX-1:0] basis  [K_MAX];
    int               lead   [K_MAX];
    int               size;
    logic [R_MAX-1:0] vector;
    if (rst_n && start) begin
      size = 0;
      ref_pivot <= '0;
      for (int k = 0; k < K_MAX; k++) begin
        vector = column[k];
        for (int b = 0; b < size; b++) if (vector[lead[b]]) vector ^= basis[b];
        if (k < count && vector != '0) begin
          basis[size] = vector;
          for (int r = R_MAX - 1; r >= 0; r--) if (vector[r]) lead[size] = r;
          size++;
          ref_pivot[k] <= 1'b1;
        end
      end
      vector = syndrome;
      for (int b = 0; b < size; b++) if (vector[lead[b]]) vector ^= basis[b];
      ref_solvable <= (vector == '0);
    end
  end

  // ==========================================================================
  // Solution stream
  // ==========================================================================

  logic [K_MAX-1:0] emitted;
  logic [R_MAX-1:0] sum;
  logic [R_MAX-1:0] final_sum;

  assign final_sum = sum ^ (sol_valid ? column[sol_column] : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || sol_start) begin
      emitted <= '0;
      sum     <= '0;
    end else if (sol_valid) begin
      emitted[sol_column] <= 1'b1;
      sum                 <= final_sum;
    end
  end

  // ==========================================================================
  // Port order
  // ==========================================================================

  a_fill_in_scan :
  assert property (fill_valid |-> phase == P_FILL && !clear && count < K_MAX)
  else $error("fill outside a scan or past K_MAX candidates");

  a_fill_rows :
  assert property (fill_valid |-> rows + fill_new <= R_MAX)
  else $error("fill past R_MAX rows");

  a_start_after_scan :
  assert property (start |-> phase == P_FILL && !fill_valid)
  else $error("elimination started outside a filled array");

  a_candidates :
  assert property (start |-> int'(candidates) == count)
  else $error("candidate count differs from the fills");

  a_sol_start :
  assert property (sol_start |-> phase == P_DONE && result)
  else $error("solution requested without a consistent elimination");

  // ==========================================================================
  // Elimination
  // ==========================================================================

  a_done_once :
  assert property (done |-> phase == P_ELIM)
  else $error("done without a start");

  a_elim_bound :
  assert property (phase == P_ELIM |-> cycles <= ELIM_MAX - 1)
  else $error("elimination past 2*K_MAX + 8 cycles");

  a_consistent :
  assert property (done |-> consistent == ref_solvable)
  else
    $error(
        "consistent is %0d for a system that is %0s",
        consistent,
        ref_solvable ? "solvable" : "not solvable"
    );

  // ==========================================================================
  // Solution
  // ==========================================================================

  a_stream_inside :
  assert property (sol_valid || sol_done |-> phase == P_SOL)
  else $error("solution stream outside sol_start to sol_done");

  a_sol_bound :
  assert property (phase == P_SOL |-> cycles <= SOL_MAX - 1)
  else $error("solution stream past K_MAX + 8 cycles");

  a_sol_column :
  assert property (sol_valid |-> int'(sol_column) < count && !emitted[sol_column])
  else $error("solution column %0d out of range or repeated", sol_column);

  a_sol_pivot :
  assert property (sol_valid |-> ref_pivot[sol_column])
  else $error("solution column %0d is not a pivot column", sol_column);

  a_sol_satisfies :
  assert property (sol_done |-> final_sum == syndrome)
  else $error("solution columns do not satisfy the system");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_consistent :
  cover property (done && consistent);

  c_inconsistent :
  cover property (done && !consistent);

  c_partial_solution :
  cover property (sol_done && emitted != '0 && emitted != ref_pivot);

endmodule

bind cq_osd_elim cq_bp_formal_props_elim #(
    .K_MAX(K_MAX),
    .R_MAX(R_MAX)
) u_formal_props_elim (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .fill_valid    (fill_valid),
    .fill_row      (fill_row),
    .fill_row_valid(fill_row_valid),
    .fill_row_new  (fill_row_new),
    .fill_row_syn  (fill_row_syn),
    .start         (start),
    .candidates    (candidates),
    .done          (done),
    .consistent    (consistent),
    .sol_start     (sol_start),
    .sol_valid     (sol_valid),
    .sol_column    (sol_column),
    .sol_done      (sol_done)
);
