// ============================================================================
// cq_osd_elim.v : OSD Gauss-Jordan elimination array
// ============================================================================

`include "cq_bp_defs.vh"

module cq_osd_elim #(
    parameter integer CODE  = 0,
    parameter integer K_MAX = `CQ_BP_KMAX_DEFAULT(CODE),
    parameter integer R_MAX = `CQ_BP_RMAX_DEFAULT(CODE)
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // fills from the order unit
    input  wire                            clear,
    input  wire                            fill_valid,
    input  wire [3*`CQ_BP_ROWW(R_MAX)-1:0] fill_row,
    input  wire [                     2:0] fill_row_valid,
    input  wire [                     2:0] fill_row_new,
    input  wire [                     2:0] fill_row_syn,
    // elimination
    input  wire                            start,
    input  wire [      `CQ_BP_KW(K_MAX):0] candidates,
    output wire                            done,
    output wire                            consistent,
    // solution stream
    input  wire                            sol_start,
    output wire                            sol_valid,
    output wire [    `CQ_BP_KW(K_MAX)-1:0] sol_column,
    output wire                            sol_done
);

  // verilog_format: off
  localparam integer KW    = `CQ_BP_KW(K_MAX);
  localparam integer ROWW  = `CQ_BP_ROWW(R_MAX);
  localparam integer STEPW = KW + 1;
  localparam integer LAST  = K_MAX - 1;

  localparam [KW:0] K_COUNT   = K_MAX[KW:0];
  localparam [KW:0] LAST_STEP = LAST[KW:0];

  localparam [2:0] ST_IDLE   = 3'd0;
  localparam [2:0] ST_SETTLE = 3'd1;
  localparam [2:0] ST_SEARCH = 3'd2;
  localparam [2:0] ST_UPDATE = 3'd3;
  localparam [2:0] ST_TEST   = 3'd4;
  // verilog_format: on

  // Lowest set bit of a row mask, as a one-hot vector. The prefix OR is
  // written as a log-depth doubling so that synthesis sees a tree.
  function [R_MAX-1:0] lowest_one;
    input [R_MAX-1:0] mask;
    reg     [R_MAX-1:0] below;
    integer             span;
    begin
      below = {mask[R_MAX-2:0], 1'b0};
      for (span = 1; span < R_MAX; span = span * 2) begin
        below = below | (below << span);
      end
      lowest_one = mask & ~below;
    end
  endfunction

  // More than one bit set, by a pairwise tree. It stands for a test of the
  // mask with its lowest bit removed, which synthesis built as a long chain.
  function many_ones;
    input [R_MAX-1:0] mask;
    reg     [R_MAX-1:0] any;
    reg     [R_MAX-1:0] many;
    integer             width;
    integer             pair;
    begin
      any  = mask;
      many = {R_MAX{1'b0}};
      for (width = R_MAX; width > 1; width = (width + 1) / 2) begin
        for (pair = 0; 2 * pair < width; pair = pair + 1) begin
          if (2 * pair + 1 < width) begin
            many[pair] = many[2*pair] | many[2*pair+1] | (any[2*pair] & any[2*pair+1]);
            any[pair]  = any[2*pair] | any[2*pair+1];
          end else begin
            many[pair] = many[2*pair];
            any[pair]  = any[2*pair];
          end
        end
      end
      many_ones = many[0];
    end
  endfunction

  // ==========================================================================
  // Fill stage
  // ==========================================================================

  reg              fill_valid_reg;
  reg [3*ROWW-1:0] fill_row_reg;
  reg [       2:0] fill_row_valid_reg;
  reg [       2:0] fill_row_new_reg;
  reg [       2:0] fill_row_syn_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= fill_valid & ~clear;
    end
    fill_row_reg       <= fill_row;
    fill_row_valid_reg <= fill_row_valid;
    fill_row_new_reg   <= fill_row_new;
    fill_row_syn_reg   <= fill_row_syn;
  end

  reg     [R_MAX-1:0] fill_hit;
  reg     [R_MAX-1:0] fill_new;
  reg     [R_MAX-1:0] fill_syn;
  integer             entry;

  always @* begin
    fill_hit = {R_MAX{1'b0}};
    fill_new = {R_MAX{1'b0}};
    fill_syn = {R_MAX{1'b0}};
    for (entry = 0; entry < 3; entry = entry + 1) begin
      if (fill_row_valid_reg[entry]) begin
        fill_hit[fill_row_reg[entry*ROWW+:ROWW]] = 1'b1;
        fill_new[fill_row_reg[entry*ROWW+:ROWW]] = fill_row_new_reg[entry];
        fill_syn[fill_row_reg[entry*ROWW+:ROWW]] = fill_row_syn_reg[entry];
      end
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  reg  [      2:0] state_reg;
  reg  [STEPW-1:0] step_reg;
  reg  [   KW-1:0] column_reg;
  reg              done_reg;
  reg              consistent_reg;

  wire [   KW-1:0] column_first;
  wire             last_step;
  wire             shift;
  wire             update;

  assign column_first = candidates[KW-1:0] - K_COUNT[KW-1:0];
  assign last_step    = (step_reg == LAST_STEP);
  assign update       = (state_reg == ST_UPDATE);
  assign shift        = fill_valid_reg | update;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      step_reg  <= {STEPW{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) state_reg <= ST_SETTLE;
        end
        ST_SETTLE: begin
          state_reg <= ST_SEARCH;
          step_reg  <= {STEPW{1'b0}};
        end
        ST_SEARCH: begin
          state_reg <= ST_UPDATE;
        end
        ST_UPDATE: begin
          step_reg  <= step_reg + 1'b1;
          state_reg <= last_step ? ST_TEST : ST_SEARCH;
        end
        ST_TEST: begin
          state_reg <= ST_IDLE;
          done_reg  <= 1'b1;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // The first column number is taken modulo 2^KW, so the top bit of the
  // candidate count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_count_top = candidates[KW];
  /* verilator lint_on UNUSEDSIGNAL */

  // Step s examines array position 0, which holds candidate s - (K_MAX - K)
  // after the K fills and s earlier shifts.
  always @(posedge clk) begin
    if (state_reg == ST_SETTLE) begin
      column_reg <= column_first;
    end else if (update) begin
      column_reg <= column_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Array
  // ==========================================================================

  reg  [K_MAX-1:0] col_reg      [0:R_MAX-1];
  reg  [R_MAX-1:0] syn_reg;
  reg  [R_MAX-1:0] used_reg;
  reg  [R_MAX-1:0] pivot_reg;
  reg  [   KW-1:0] pivot_col_reg[0:R_MAX-1];

  wire [R_MAX-1:0] head;
  wire [R_MAX-1:0] open_rows;
  wire [R_MAX-1:0] eliminate;

  // Pivot search
  reg  [R_MAX-1:0] select_reg;
  reg              found_reg;

  always @(posedge clk) begin
    if (state_reg == ST_SEARCH) begin
      select_reg <= lowest_one(open_rows);
      found_reg  <= |open_rows;
    end
  end

  // Pivot row
  reg     [K_MAX-1:0] pivot_bits;
  reg                 pivot_syn;
  integer             row;

  always @* begin
    pivot_bits = {K_MAX{1'b0}};
    pivot_syn  = 1'b0;
    for (row = 0; row < R_MAX; row = row + 1) begin
      pivot_bits = pivot_bits | ({K_MAX{select_reg[row]}} & col_reg[row]);
      pivot_syn  = pivot_syn | (select_reg[row] & syn_reg[row]);
    end
  end

  assign eliminate = head & ~select_reg & {R_MAX{update & found_reg}};

  // Row update
  genvar r;

  generate
    for (r = 0; r < R_MAX; r = r + 1) begin : g_row
      assign head[r]      = col_reg[r][0];
      assign open_rows[r] = head[r] & ~pivot_reg[r];

      always @(posedge clk) begin
        if (clear) begin
          col_reg[r] <= {K_MAX{1'b0}};
        end else if (shift) begin
          col_reg[r] <= {
            fill_valid_reg & fill_hit[r],
            col_reg[r][K_MAX-1:1] ^ (pivot_bits[K_MAX-1:1] & {(K_MAX - 1) {eliminate[r]}})
          };
        end
      end

      always @(posedge clk) begin
        if (clear) begin
          syn_reg[r] <= 1'b0;
        end else if (fill_valid_reg & fill_new[r]) begin
          syn_reg[r] <= fill_syn[r];
        end else if (eliminate[r]) begin
          syn_reg[r] <= syn_reg[r] ^ pivot_syn;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          used_reg[r]  <= 1'b0;
          pivot_reg[r] <= 1'b0;
        end else begin
          if (fill_valid_reg & fill_new[r]) used_reg[r] <= 1'b1;
          if (update & found_reg & select_reg[r]) pivot_reg[r] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (update & select_reg[r]) pivot_col_reg[r] <= column_reg;
      end
    end
  endgenerate

  // ==========================================================================
  // Consistency
  // ==========================================================================

  always @(posedge clk) begin
    if (state_reg == ST_TEST) begin
      consistent_reg <= ~|(used_reg & ~pivot_reg & syn_reg);
    end
  end

  assign done       = done_reg;
  assign consistent = consistent_reg;

  // ==========================================================================
  // Solution stream
  // ==========================================================================

  reg  [R_MAX-1:0] pending_reg;
  reg              sol_busy_reg;
  reg              sol_valid_reg;
  reg              sol_done_reg;
  reg  [   KW-1:0] sol_column_reg;

  wire [R_MAX-1:0] sol_rest;
  reg  [   KW-1:0] sol_pick_col;
  wire             sol_last;

  // Clearing the lowest pending row as x & (x - 1) gives synthesis a carry
  // network to build, where the one-hot pick became a long chain.
  assign sol_rest = pending_reg & (pending_reg - 1'b1);
  assign sol_last = ~many_ones(pending_reg);

  // The column of the lowest pending row is picked by a tree of muxes, so
  // the column register does not wait for a prefix chain.
  reg     [R_MAX-1:0] pick_any;
  reg     [   KW-1:0] pick_col   [0:R_MAX-1];
  integer             pick_width;
  integer             pick_pair;

  always @* begin
    for (row = 0; row < R_MAX; row = row + 1) begin
      pick_any[row] = pending_reg[row];
      pick_col[row] = pending_reg[row] ? pivot_col_reg[row] : {KW{1'b0}};
    end
    for (pick_width = R_MAX; pick_width > 1; pick_width = (pick_width + 1) / 2) begin
      for (pick_pair = 0; 2 * pick_pair < pick_width; pick_pair = pick_pair + 1) begin
        if (2 * pick_pair + 1 < pick_width) begin
          pick_col[pick_pair] = pick_any[2*pick_pair] ? pick_col[2*pick_pair] :
              pick_col[2*pick_pair+1];
          pick_any[pick_pair] = pick_any[2*pick_pair] | pick_any[2*pick_pair+1];
        end else begin
          pick_col[pick_pair] = pick_col[2*pick_pair];
          pick_any[pick_pair] = pick_any[2*pick_pair];
        end
      end
    end
    sol_pick_col = pick_col[0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sol_busy_reg  <= 1'b0;
      sol_valid_reg <= 1'b0;
      sol_done_reg  <= 1'b0;
    end else begin
      sol_valid_reg <= sol_busy_reg & (|pending_reg);
      sol_done_reg  <= sol_busy_reg & sol_last;
      if (sol_start) begin
        sol_busy_reg <= 1'b1;
      end else if (sol_busy_reg & sol_last) begin
        sol_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sol_start) begin
      pending_reg <= pivot_reg & syn_reg;
    end else if (sol_busy_reg) begin
      pending_reg <= sol_rest;
    end
    sol_column_reg <= sol_pick_col;
  end

  assign sol_valid  = sol_valid_reg;
  assign sol_column = sol_column_reg;
  assign sol_done   = sol_done_reg;

endmodule
