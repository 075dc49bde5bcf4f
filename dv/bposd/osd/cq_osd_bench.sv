// ============================================================================
// cq_osd_bench.sv : OSD order and eliminate pair for the unit testbench
// ============================================================================

`include "cq_bp_defs.vh"

module cq_osd_bench #(
    parameter int CODE       = 0,
    parameter int CHECK_TYPE = 0,
    parameter int W          = `CQ_BP_W_DEFAULT(CODE),
    parameter int K_MAX      = `CQ_BP_KMAX_DEFAULT(CODE),
    parameter int R_MAX      = `CQ_BP_RMAX_DEFAULT(CODE),
    parameter int E_MAX      = `CQ_BP_EMAX_DEFAULT(CODE)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // order
    input  logic                                 start,
    input  logic [            `CQ_BP_RNW(W)-1:0] rounds,
    input  logic                                 final_window,
    output logic                                 post_rd_en,
    output logic [             `CQ_BP_RW(W)-1:0] post_rd_round,
    input  logic [8*`CQ_BP_ROUND_VARS(CODE)-1:0] post_rd_data,
    input  logic [    W*`CQ_BP_CHECKS(CODE)-1:0] detectors,
    output logic                                 fill_valid,
    output logic [     3*`CQ_BP_ROWW(R_MAX)-1:0] fill_row,
    output logic [                          2:0] fill_row_valid,
    output logic [                          2:0] fill_row_new,
    output logic [                          2:0] fill_row_syn,
    output logic                                 done,
    output logic                                 uncovered,
    output logic [                          1:0] stop_reason,
    output logic [           `CQ_BP_KW(K_MAX):0] candidates,
    output logic [         `CQ_BP_ROWW(R_MAX):0] rows_used,
    output logic [         `CQ_BP_KW(K_MAX)+1:0] examined,
    input  logic [         `CQ_BP_KW(K_MAX)-1:0] cand_index,
    output logic [       `CQ_BP_VW(CODE, W)-1:0] cand_var,
    // eliminate
    input  logic                                 elim_start,
    output logic                                 elim_done,
    output logic                                 consistent,
    input  logic                                 sol_start,
    output logic                                 sol_valid,
    output logic [         `CQ_BP_KW(K_MAX)-1:0] sol_column,
    output logic                                 sol_done
);

  cq_osd_order #(
      .CODE      (CODE),
      .CHECK_TYPE(CHECK_TYPE),
      .W         (W),
      .K_MAX     (K_MAX),
      .R_MAX     (R_MAX),
      .E_MAX     (E_MAX)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .rounds        (rounds),
      .final_window  (final_window),
      .post_rd_en    (post_rd_en),
      .post_rd_round (post_rd_round),
      .post_rd_data  (post_rd_data),
      .detectors     (detectors),
      .fill_valid    (fill_valid),
      .fill_row      (fill_row),
      .fill_row_valid(fill_row_valid),
      .fill_row_new  (fill_row_new),
      .fill_row_syn  (fill_row_syn),
      .done          (done),
      .uncovered     (uncovered),
      .stop_reason   (stop_reason),
      .candidates    (candidates),
      .rows_used     (rows_used),
      .examined      (examined),
      .cand_index    (cand_index),
      .cand_var      (cand_var)
  );

  cq_osd_elim #(
      .CODE (CODE),
      .K_MAX(K_MAX),
      .R_MAX(R_MAX)
  ) u_elim (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (start),
      .fill_valid    (fill_valid),
      .fill_row      (fill_row),
      .fill_row_valid(fill_row_valid),
      .fill_row_new  (fill_row_new),
      .fill_row_syn  (fill_row_syn),
      .start         (elim_start),
      .candidates    (candidates),
      .done          (elim_done),
      .consistent    (consistent),
      .sol_start     (sol_start),
      .sol_valid     (sol_valid),
      .sol_column    (sol_column),
      .sol_done      (sol_done)
  );

endmodule
