// ============================================================================
// cq_osd_order.v : OSD candidate order and row map
// ============================================================================

`include "cq_bp_defs.vh"

module cq_osd_order #(
    parameter integer CODE       = 0,
    parameter integer CHECK_TYPE = 0,
    parameter integer W          = `CQ_BP_W_DEFAULT(CODE),
    parameter integer K_MAX      = `CQ_BP_KMAX_DEFAULT(CODE),
    parameter integer R_MAX      = `CQ_BP_RMAX_DEFAULT(CODE),
    parameter integer E_MAX      = `CQ_BP_EMAX_DEFAULT(CODE)
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // window
    input  wire                                 start,
    input  wire [            `CQ_BP_RNW(W)-1:0] rounds,
    input  wire                                 final_window,
    // engine
    output wire                                 post_rd_en,
    output wire [             `CQ_BP_RW(W)-1:0] post_rd_round,
    input  wire [8*`CQ_BP_ROUND_VARS(CODE)-1:0] post_rd_data,
    input  wire [    W*`CQ_BP_CHECKS(CODE)-1:0] detectors,
    // candidate fills
    output wire                                 fill_valid,
    output wire [     3*`CQ_BP_ROWW(R_MAX)-1:0] fill_row,
    output wire [                          2:0] fill_row_valid,
    output wire [                          2:0] fill_row_new,
    output wire [                          2:0] fill_row_syn,
    // result
    output wire                                 done,
    output wire                                 uncovered,
    output wire [                          1:0] stop_reason,
    output wire [           `CQ_BP_KW(K_MAX):0] candidates,
    output wire [         `CQ_BP_ROWW(R_MAX):0] rows_used,
    output wire [         `CQ_BP_KW(K_MAX)+1:0] examined,
    // candidate list
    input  wire [         `CQ_BP_KW(K_MAX)-1:0] cand_index,
    output wire [       `CQ_BP_VW(CODE, W)-1:0] cand_var
);

  // The shared include also holds status fields that this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "cq_bp_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer M     = BP_CHECKS;
  localparam integer N     = BP_QUBITS;
  localparam integer V     = BP_ROUND_VARS;
  localparam integer RW    = `CQ_BP_RW(W);
  localparam integer RNW   = `CQ_BP_RNW(W);
  localparam integer VW    = `CQ_BP_VW(CODE, W);
  localparam integer DW    = `CQ_BP_DW(CODE, W);
  localparam integer KW    = `CQ_BP_KW(K_MAX);
  localparam integer ROWW  = `CQ_BP_ROWW(R_MAX);
  localparam integer EW    = KW + 2;
  localparam integer CW    = $clog2(M);
  localparam integer JW    = $clog2(V);
  localparam integer DETS  = W * M;

  localparam [KW:0]   K_LIMIT = K_MAX[KW:0];
  localparam [ROWW:0] R_LIMIT = R_MAX[ROWW:0];
  localparam [EW-1:0] E_LIMIT = E_MAX[EW-1:0];
  localparam [JW-1:0] N_INDEX = N[JW-1:0];
  localparam [CW-1:0] N_LOW   = N[CW-1:0];
  localparam [DW-1:0] M_STEP  = M[DW-1:0];
  // verilog_format: on

  // ==========================================================================
  // Control
  // ==========================================================================

  reg            running_reg;
  reg            stopped_reg;
  reg            finish_reg;
  reg            done_reg;
  reg  [    1:0] stop_reason_reg;
  reg            uncovered_reg;
  reg  [RNW-1:0] rounds_reg;

  wire           scan_drained;
  wire           scan_valid;
  wire [ RW-1:0] scan_round;
  wire [ JW-1:0] scan_index;

  reg            b_valid_reg;
  wire           scan_halt;
  wire           b_active;
  wire           stop_limit;
  wire           stop_exhausted;
  wire [    1:0] stop_limit_reason;

  always @(posedge clk) begin
    if (start) begin
      rounds_reg <= rounds;
    end
  end

  // ==========================================================================
  // Scan
  // ==========================================================================

  assign scan_halt = stopped_reg & ~start;

  cq_osd_scan #(
      .CODE(CODE),
      .W   (W)
  ) u_scan (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .halt         (scan_halt),
      .rounds       (rounds),
      .final_window (final_window),
      .drained      (scan_drained),
      .post_rd_en   (post_rd_en),
      .post_rd_round(post_rd_round),
      .post_rd_data (post_rd_data),
      .var_valid    (scan_valid),
      .var_round    (scan_round),
      .var_index    (scan_index)
  );

  // ==========================================================================
  // Detectors of a variable
  // ==========================================================================
  // The three checks of each data qubit, in ascending order, form a
  // constant table made from the wiring functions. Tables indexed by a
  // field are padded with zeros to a power of two, so that no read can
  // pass their end.

  wire [3*CW-1:0] qubit_checks[0:(1<<JW)-1];

  genvar q;

  generate
    for (q = N; q < (1 << JW); q = q + 1) begin : g_qubit_pad
      assign qubit_checks[q] = {(3 * CW) {1'b0}};
    end

    for (q = 0; q < N; q = q + 1) begin : g_qubit
      localparam integer C0 = bp_qubit_check(q, 0);
      localparam integer C1 = bp_qubit_check(q, 1);
      localparam integer C2 = bp_qubit_check(q, 2);
      localparam integer LOW = (C0 < C1) ? ((C0 < C2) ? C0 : C2) : ((C1 < C2) ? C1 : C2);
      localparam integer HIGH = (C0 > C1) ? ((C0 > C2) ? C0 : C2) : ((C1 > C2) ? C1 : C2);
      localparam integer MID = C0 + C1 + C2 - LOW - HIGH;
      localparam [CW-1:0] LOW_C = LOW[CW-1:0];
      localparam [CW-1:0] MID_C = MID[CW-1:0];
      localparam [CW-1:0] HIGH_C = HIGH[CW-1:0];
      assign qubit_checks[q] = {HIGH_C, MID_C, LOW_C};
    end
  endgenerate

  wire [  DW-1:0] round_base    [0:(1<<RW)-1];
  wire [  VW-1:0] round_var_base[0:(1<<RW)-1];
  wire            a_meas;
  wire [  CW-1:0] a_meas_check;
  wire [3*CW-1:0] a_checks;
  wire            a_has_next;
  wire [  DW-1:0] a_det0;
  wire [  DW-1:0] a_det1;
  wire [  DW-1:0] a_det2;
  wire [  VW-1:0] a_var;

  genvar round;

  generate
    for (round = W; round < (1 << RW); round = round + 1) begin : g_round_pad
      assign round_base[round]     = {DW{1'b0}};
      assign round_var_base[round] = {VW{1'b0}};
    end

    for (round = 0; round < W; round = round + 1) begin : g_round
      localparam integer DET_BASE = round * M;
      localparam integer VAR_BASE = round * V;
      assign round_base[round]     = DET_BASE[DW-1:0];
      assign round_var_base[round] = VAR_BASE[VW-1:0];
    end
  endgenerate

  wire [DW-1:0] a_base;
  wire [VW-1:0] a_var_base;

  assign a_base       = round_base[scan_round];
  assign a_var_base   = round_var_base[scan_round];

  assign a_meas       = (scan_index >= N_INDEX);
  assign a_meas_check = scan_index[CW-1:0] - N_LOW;
  assign a_checks     = qubit_checks[a_meas?{JW{1'b0}} : scan_index];
  assign a_has_next   = ({{(RNW - RW) {1'b0}}, scan_round} < rounds_reg - 1'b1);

  assign a_det0       = a_base + {{(DW - CW) {1'b0}}, a_meas ? a_meas_check : a_checks[0+:CW]};
  assign a_det1       = a_meas ? a_det0 + M_STEP : a_base + {{(DW - CW) {1'b0}}, a_checks[CW+:CW]};
  assign a_det2       = a_base + {{(DW - CW) {1'b0}}, a_checks[2*CW+:CW]};
  assign a_var        = a_var_base + {{(VW - JW) {1'b0}}, scan_index};

  reg [DW-1:0] b_det_reg       [0:2];
  reg [   2:0] b_det_valid_reg;
  reg [VW-1:0] b_var_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= scan_valid & ~stopped_reg & running_reg;
    end
    b_det_reg[0]    <= a_det0;
    b_det_reg[1]    <= a_det1;
    b_det_reg[2]    <= a_det2;
    b_det_valid_reg <= a_meas ? {1'b0, a_has_next, 1'b1} : 3'b111;
    b_var_reg       <= a_var;
  end

  // ==========================================================================
  // Row map
  // ==========================================================================
  // The lookup, the row limit and the map write of one variable happen in
  // one cycle, so the next variable already sees the rows of this one and
  // candidates that share a detector need no forwarding.

  reg  [   DETS-1:0] map_valid_reg;
  reg  [   ROWW-1:0] map_row_reg        [   0:DETS-1];

  reg  [       KW:0] candidates_reg;
  reg  [     ROWW:0] rows_used_reg;
  reg  [     EW-1:0] examined_reg;

  wire [        2:0] b_known;
  wire [        2:0] b_new;
  wire [        2:0] b_syn;
  wire [   ROWW-1:0] b_old_row          [        0:2];
  wire [   ROWW-1:0] b_row              [        0:2];
  wire [        1:0] b_new_count;
  wire [     ROWW:0] b_rows_after;
  wire               b_take;
  wire [       KW:0] b_candidates_after;
  wire [     EW-1:0] b_examined_after;
  wire [     ROWW:0] b_first_row        [        0:2];
  reg  [        3:1] room_reg;
  wire               b_fits;

  wire [(1<<DW)-1:0] map_valid_span;
  wire [(1<<DW)-1:0] detectors_span;
  wire [   ROWW-1:0] map_row_span       [0:(1<<DW)-1];

  genvar e;

  generate
    for (e = 0; e < (1 << DW); e = e + 1) begin : g_span
      if (e < DETS) begin : g_used
        assign map_valid_span[e] = map_valid_reg[e];
        assign detectors_span[e] = detectors[e];
        assign map_row_span[e]   = map_row_reg[e];
      end else begin : g_pad
        assign map_valid_span[e] = 1'b0;
        assign detectors_span[e] = 1'b0;
        assign map_row_span[e]   = {ROWW{1'b0}};
      end
    end

    for (e = 0; e < 3; e = e + 1) begin : g_entry
      assign b_known[e]   = map_valid_span[b_det_reg[e]];
      assign b_old_row[e] = map_row_span[b_det_reg[e]];
      assign b_new[e]     = b_det_valid_reg[e] & ~b_known[e];
      assign b_syn[e]     = detectors_span[b_det_reg[e]] & b_new[e];
      assign b_row[e]     = b_new[e] ? b_first_row[e][ROWW-1:0] : b_old_row[e];
    end
  endgenerate

  assign b_first_row[0]     = rows_used_reg;
  assign b_first_row[1]     = rows_used_reg + b_new[0];
  assign b_first_row[2]     = rows_used_reg + b_new[0] + b_new[1];
  assign b_new_count        = {1'b0, b_new[0]} + {1'b0, b_new[1]} + {1'b0, b_new[2]};
  assign b_rows_after       = rows_used_reg + {{(ROWW - 1) {1'b0}}, b_new_count};

  // room_reg[k] holds rows_used_reg + k <= R_LIMIT, so the row limit test
  // of a variable is a pick of one flag and not an add and compare.
  assign b_fits             = (b_new_count == 2'd0) | room_reg[b_new_count];

  assign b_active           = b_valid_reg & ~stopped_reg;
  assign b_take             = b_active & b_fits;
  assign b_candidates_after = candidates_reg + b_take;
  assign b_examined_after   = examined_reg + 1'b1;

  genvar d;

  generate
    for (d = 0; d < DETS; d = d + 1) begin : g_det
      wire [2:0] claim;

      assign claim[0] = b_new[0] & (b_det_reg[0] == d);
      assign claim[1] = b_new[1] & (b_det_reg[1] == d);
      assign claim[2] = b_new[2] & (b_det_reg[2] == d);

      always @(posedge clk) begin
        if (!rst_n || start) begin
          map_valid_reg[d] <= 1'b0;
        end else if (b_take & |claim) begin
          map_valid_reg[d] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (b_take & |claim) begin
          map_row_reg[d] <= claim[0] ? b_row[0] : claim[1] ? b_row[1] : b_row[2];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Counts and stop
  // ==========================================================================

  // The K limit test is made on candidates_reg for either outcome of
  // b_take, which then picks one, because b_take arrives late.
  wire k_full = candidates_reg == K_LIMIT;
  wire k_last = candidates_reg == K_LIMIT - 1'b1;
  wire k_hit = b_take ? k_last : k_full;

  assign stop_limit = b_active & (k_hit | (b_examined_after == E_LIMIT));
  assign stop_limit_reason = k_hit ? STOP_K : STOP_E;
  assign stop_exhausted = running_reg & ~stopped_reg & scan_drained & ~b_valid_reg;

  function [3:1] room_after;
    input [ROWW:0] rows;
    integer extra;
    begin
      for (extra = 1; extra <= 3; extra = extra + 1) begin
        room_after[extra] = {1'b0, rows} + extra[ROWW+1:0] <= {1'b0, R_LIMIT};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg     <= 1'b0;
      stopped_reg     <= 1'b0;
      finish_reg      <= 1'b0;
      done_reg        <= 1'b0;
      candidates_reg  <= {(KW + 1) {1'b0}};
      rows_used_reg   <= {(ROWW + 1) {1'b0}};
      room_reg        <= room_after({(ROWW + 1) {1'b0}});
      examined_reg    <= {EW{1'b0}};
      stop_reason_reg <= STOP_EXHAUSTED;
    end else if (start) begin
      running_reg     <= 1'b1;
      stopped_reg     <= 1'b0;
      finish_reg      <= 1'b0;
      done_reg        <= 1'b0;
      candidates_reg  <= {(KW + 1) {1'b0}};
      rows_used_reg   <= {(ROWW + 1) {1'b0}};
      room_reg        <= room_after({(ROWW + 1) {1'b0}});
      examined_reg    <= {EW{1'b0}};
      stop_reason_reg <= STOP_EXHAUSTED;
    end else begin
      finish_reg <= 1'b0;
      done_reg   <= finish_reg;
      if (b_active) begin
        examined_reg <= b_examined_after;
      end
      if (b_take) begin
        candidates_reg <= b_candidates_after;
        rows_used_reg  <= b_rows_after;
        room_reg       <= room_after(b_rows_after);
      end
      if (stop_limit) begin
        stopped_reg     <= 1'b1;
        finish_reg      <= 1'b1;
        stop_reason_reg <= stop_limit_reason;
      end else if (stop_exhausted) begin
        stopped_reg     <= 1'b1;
        finish_reg      <= 1'b1;
        stop_reason_reg <= STOP_EXHAUSTED;
      end
      if (finish_reg) running_reg <= 1'b0;
    end
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================
  // A detector past the window's rounds is never a defect.

  wire [DETS-1:0] in_window;

  generate
    for (d = 0; d < DETS; d = d + 1) begin : g_window
      assign in_window[d] = (d / M) < rounds_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (finish_reg) begin
      uncovered_reg <= |(detectors & ~map_valid_reg & in_window);
    end
  end

  // ==========================================================================
  // Candidate list
  // ==========================================================================

  reg [VW-1:0] cand_list_reg[0:K_MAX-1];

  always @(posedge clk) begin
    if (b_take) cand_list_reg[candidates_reg[KW-1:0]] <= b_var_reg;
  end

  assign cand_var = cand_list_reg[cand_index];

  // ==========================================================================
  // Fill
  // ==========================================================================

  reg              fill_valid_reg;
  reg [3*ROWW-1:0] fill_row_reg;
  reg [       2:0] fill_row_valid_reg;
  reg [       2:0] fill_row_new_reg;
  reg [       2:0] fill_row_syn_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= b_take;
    end
    fill_row_reg       <= {b_row[2], b_row[1], b_row[0]};
    fill_row_valid_reg <= b_det_valid_reg;
    fill_row_new_reg   <= b_new;
    fill_row_syn_reg   <= b_syn;
  end

  assign fill_valid     = fill_valid_reg;
  assign fill_row       = fill_row_reg;
  assign fill_row_valid = fill_row_valid_reg;
  assign fill_row_new   = fill_row_new_reg;
  assign fill_row_syn   = fill_row_syn_reg;

  assign done           = done_reg;
  assign uncovered      = uncovered_reg;
  assign stop_reason    = stop_reason_reg;
  assign candidates     = candidates_reg;
  assign rows_used      = rows_used_reg;
  assign examined       = examined_reg;

endmodule
