// ============================================================================
// cq_formal_osd_elim.sv : OSD elimination proof harness
// ============================================================================

`include "cq_bp_defs.vh"

module cq_formal_osd_elim #(
    parameter integer CODE  = 1,
    parameter integer K_MAX = 4,
    parameter integer R_MAX = 6
) (
    clk,
    rst_n,
    clear,
    fill_valid,
    fill_row,
    fill_row_valid,
    fill_row_new,
    fill_row_syn,
    start,
    sol_start
);

  // verilog_format: off
  localparam integer KW        = `CQ_BP_KW(K_MAX);
  localparam integer ROWW      = `CQ_BP_ROWW(R_MAX);
  localparam integer SUBSETS   = 1 << K_MAX;
  localparam integer ELIM_MAX  = 2 * K_MAX + 8;
  localparam integer SOL_MAX   = K_MAX + 8;
  localparam integer CYCLE_W   = $clog2(ELIM_MAX + 2);

  localparam [2:0] P_IDLE = 3'd0;
  localparam [2:0] P_FILL = 3'd1;
  localparam [2:0] P_ELIM = 3'd2;
  localparam [2:0] P_DONE = 3'd3;
  localparam [2:0] P_SOL  = 3'd4;
  // verilog_format: on

  // verilog_format: off
  input                clk;
  input                rst_n;
  input                clear;
  input                fill_valid;
  input [3*ROWW-1:0]   fill_row;
  input [       2:0]   fill_row_valid;
  input [       2:0]   fill_row_new;
  input [       2:0]   fill_row_syn;
  input                start;
  input                sol_start;
  // verilog_format: on

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  reg  [  KW:0] count_reg;
  wire          done;
  wire          consistent;
  wire          sol_valid;
  wire [KW-1:0] sol_column;
  wire          sol_done;

  cq_osd_elim #(
      .CODE (CODE),
      .K_MAX(K_MAX),
      .R_MAX(R_MAX)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .fill_valid    (fill_valid),
      .fill_row      (fill_row),
      .fill_row_valid(fill_row_valid),
      .fill_row_new  (fill_row_new),
      .fill_row_syn  (fill_row_syn),
      .start         (start),
      .candidates    (count_reg),
      .done          (done),
      .consistent    (consistent),
      .sol_start     (sol_start),
      .sol_valid     (sol_valid),
      .sol_column    (sol_column),
      .sol_done      (sol_done)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // ==========================================================================
  // Phase of the scan and the array
  // ==========================================================================

  reg [        2:0] phase_reg;
  reg               result_reg;
  reg [CYCLE_W-1:0] cycles_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg  <= P_IDLE;
      result_reg <= 1'b0;
      cycles_reg <= {CYCLE_W{1'b0}};
    end else begin
      if (phase_reg == P_ELIM || phase_reg == P_SOL) cycles_reg <= cycles_reg + 1'b1;
      case (phase_reg)
        P_ELIM: begin
          if (done) begin
            phase_reg  <= P_DONE;
            result_reg <= consistent;
          end
        end
        P_SOL: begin
          if (sol_done) phase_reg <= P_DONE;
        end
        default: begin
          if (clear) phase_reg <= P_FILL;
          else if (start) phase_reg <= P_ELIM;
          else if (sol_start) phase_reg <= P_SOL;
          if (start || sol_start) cycles_reg <= {{(CYCLE_W - 1) {1'b0}}, 1'b1};
          if (sol_start) result_reg <= 1'b0;
        end
      endcase
    end
  end

  // ==========================================================================
  // Shadow of the original system
  // ==========================================================================
  // Columns and syndrome bits as the fill port wrote them, before any row
  // operation.

  reg  [R_MAX-1:0] column_reg   [0:K_MAX-1];
  reg  [R_MAX-1:0] syndrome_reg;
  reg  [   ROWW:0] rows_reg;

  wire [ ROWW-1:0] entry_row    [      0:2];
  wire [      1:0] new_before   [      0:2];
  wire [      1:0] new_total;

  assign entry_row[0]  = fill_row[0*ROWW+:ROWW];
  assign entry_row[1]  = fill_row[1*ROWW+:ROWW];
  assign entry_row[2]  = fill_row[2*ROWW+:ROWW];
  assign new_before[0] = 2'd0;
  assign new_before[1] = {1'b0, fill_row_valid[0] & fill_row_new[0]};
  assign new_before[2] = new_before[1] + {1'b0, fill_row_valid[1] & fill_row_new[1]};
  assign new_total     = new_before[2] + {1'b0, fill_row_valid[2] & fill_row_new[2]};

  reg     [R_MAX-1:0] fill_column;
  integer             shadow_entry;
  integer             shadow_k;

  always @(*) begin
    fill_column = {R_MAX{1'b0}};
    for (shadow_entry = 0; shadow_entry < 3; shadow_entry = shadow_entry + 1) begin
      if (fill_row_valid[shadow_entry])
        fill_column = fill_column | ({{(R_MAX - 1) {1'b0}}, 1'b1} << entry_row[shadow_entry]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg    <= {(KW + 1) {1'b0}};
      rows_reg     <= {(ROWW + 1) {1'b0}};
      syndrome_reg <= {R_MAX{1'b0}};
      for (shadow_k = 0; shadow_k < K_MAX; shadow_k = shadow_k + 1)
      column_reg[shadow_k] <= {R_MAX{1'b0}};
    end else if (fill_valid) begin
      count_reg <= count_reg + 1'b1;
      rows_reg  <= rows_reg + {{(ROWW - 1) {1'b0}}, new_total};
      for (shadow_k = 0; shadow_k < K_MAX; shadow_k = shadow_k + 1)
      if (count_reg == shadow_k) column_reg[shadow_k] <= fill_column;
      for (shadow_entry = 0; shadow_entry < 3; shadow_entry = shadow_entry + 1) begin
        if (fill_row_valid[shadow_entry] && fill_row_new[shadow_entry])
          syndrome_reg[entry_row[shadow_entry]] <= fill_row_syn[shadow_entry];
      end
    end
  end

  // ==========================================================================
  // Order unit rules at the fill port
  // ==========================================================================
  // A candidate has one, two or three detectors, packed from entry 0. Its
  // new rows take the next free rows in entry order, its old rows are rows
  // in use, and no row appears twice. A candidate that would pass R_MAX rows
  // is skipped by the order unit, so it never reaches the port.

  integer rule_entry;
  integer rule_other;

  always @(*) begin
    rule_entry = 0;
    rule_other = 0;
    if (!rst_n) begin
      assume (!fill_valid && !start && !sol_start);
    end else begin
      if (clear) assume (phase_reg != P_ELIM && phase_reg != P_SOL);
      if (fill_valid) begin
        assume (phase_reg == P_FILL && !clear);
        assume (count_reg < K_MAX);
        assume (fill_row_valid == 3'b001 || fill_row_valid == 3'b011 || fill_row_valid == 3'b111);
        assume ({1'b0, rows_reg} + {{ROWW{1'b0}}, new_total} <= R_MAX);
        for (rule_entry = 0; rule_entry < 3; rule_entry = rule_entry + 1) begin
          if (fill_row_valid[rule_entry] && fill_row_new[rule_entry])
            assume (entry_row[rule_entry] == rows_reg + {{(ROWW - 1) {1'b0}}, new_before[rule_entry]});
          if (fill_row_valid[rule_entry] && !fill_row_new[rule_entry])
            assume (entry_row[rule_entry] < rows_reg);
          for (rule_other = 0; rule_other < rule_entry; rule_other = rule_other + 1) begin
            if (fill_row_valid[rule_entry] && fill_row_valid[rule_other])
              assume (entry_row[rule_entry] != entry_row[rule_other]);
          end
        end
      end
      if (start) assume (phase_reg == P_FILL && !clear && !fill_valid);
      if (sol_start) assume (phase_reg == P_DONE && result_reg && !clear);
    end
  end

  // ==========================================================================
  // Reference solvability and pivots
  // ==========================================================================
  // With K_MAX this small every subset of the columns is tried. The system
  // is solvable when some subset XORs to the syndrome. Column k is a pivot
  // column when no subset of the earlier columns XORs to it, which is the
  // pivot set that column-by-column elimination must find.

  reg     [R_MAX-1:0] subset_sum[0:SUBSETS-1];
  reg                 solvable;
  reg     [K_MAX-1:0] pivot;
  integer             subset;
  integer             ref_k;

  always @(*) begin
    solvable = 1'b0;
    for (subset = 0; subset < SUBSETS; subset = subset + 1) begin
      subset_sum[subset] = {R_MAX{1'b0}};
      for (ref_k = 0; ref_k < K_MAX; ref_k = ref_k + 1) begin
        if (subset[ref_k]) subset_sum[subset] = subset_sum[subset] ^ column_reg[ref_k];
      end
      if (subset_sum[subset] == syndrome_reg) solvable = 1'b1;
    end
    for (ref_k = 0; ref_k < K_MAX; ref_k = ref_k + 1) begin
      pivot[ref_k] = (ref_k < count_reg);
      for (subset = 0; subset < SUBSETS; subset = subset + 1) begin
        if (subset < (1 << ref_k) && subset_sum[subset] == column_reg[ref_k]) pivot[ref_k] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Solution stream
  // ==========================================================================

  reg     [K_MAX-1:0] emitted_reg;
  reg     [R_MAX-1:0] sum_reg;
  reg     [R_MAX-1:0] stream_column;
  reg     [R_MAX-1:0] final_sum;
  integer             stream_k;

  always @(*) begin
    stream_column = {R_MAX{1'b0}};
    for (stream_k = 0; stream_k < K_MAX; stream_k = stream_k + 1) begin
      if (sol_valid && sol_column == stream_k) stream_column = column_reg[stream_k];
    end
    final_sum = sum_reg ^ stream_column;
  end

  always @(posedge clk) begin
    if (!rst_n || sol_start) begin
      emitted_reg <= {K_MAX{1'b0}};
      sum_reg     <= {R_MAX{1'b0}};
    end else if (sol_valid) begin
      emitted_reg[sol_column] <= 1'b1;
      sum_reg                 <= final_sum;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      // done once per start, one cycle inside the step bound so that the
      // next step can start within it
      if (done) assert (phase_reg == P_ELIM);
      if (phase_reg == P_ELIM) assert (cycles_reg <= ELIM_MAX - 1);

      // consistent exactly when the original system has a solution
      if (done) assert (consistent == solvable);

      // the stream only between sol_start and sol_done
      if (sol_valid || sol_done) assert (phase_reg == P_SOL);
      if (phase_reg == P_SOL) assert (cycles_reg <= SOL_MAX - 1);

      // each column once, a taken candidate and a pivot column
      if (sol_valid) begin
        assert ({1'b0, sol_column} < count_reg);
        assert (!emitted_reg[sol_column]);
        assert (pivot[sol_column]);
      end

      // the streamed columns satisfy the original system
      if (sol_done) assert (final_sum == syndrome_reg);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  reg streamed_reg;

  always @(posedge clk) begin
    if (!rst_n || sol_start) streamed_reg <= 1'b0;
    else if (sol_valid) streamed_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (done && consistent && count_reg == K_MAX);
      cover (done && !consistent && count_reg == K_MAX);
      cover (done && consistent && rows_reg == R_MAX);
      cover (sol_done && streamed_reg && emitted_reg != pivot && rows_reg == R_MAX);
      cover (sol_done && !streamed_reg && !sol_valid);
    end
  end

endmodule
