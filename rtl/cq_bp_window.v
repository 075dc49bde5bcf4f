// ============================================================================
// cq_bp_window.v : BP+OSD window control
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bp_window #(
    parameter integer CODE       = 0,
    parameter integer CHECK_TYPE = 0,
    parameter integer W          = `CQ_BP_W_DEFAULT(CODE),
    parameter integer C          = `CQ_BP_C_DEFAULT(CODE),
    // the bound checker takes its step bounds from these
    /* verilator lint_off UNUSEDPARAM */
    parameter integer K_MAX      = `CQ_BP_KMAX_DEFAULT(CODE),
    parameter integer R_MAX      = `CQ_BP_RMAX_DEFAULT(CODE),
    parameter integer E_MAX      = `CQ_BP_EMAX_DEFAULT(CODE)
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // settings from the registers
    input  wire                           cfg_osd_enable,
    input  wire [       `CQ_BP_LLR_W-1:0] cfg_llr_data,
    input  wire [       `CQ_BP_LLR_W-1:0] cfg_llr_meas,
    input  wire [      `CQ_BP_ITER_W-1:0] cfg_limit,
    input  wire [     `CQ_BP_SCALE_W-1:0] cfg_scale,
    // syndrome ring
    input  wire [  `CQ_BP_CNTW(W, C)-1:0] ring_count,
    input  wire [                  W-1:0] ring_final,
    output wire                           rd_en,
    output wire [       `CQ_BP_RW(W)-1:0] rd_index,
    input  wire [`CQ_BP_CHECKS(CODE)-1:0] rd_det,
    input  wire                           rd_protocol,
    output wire                           free_valid,
    output wire [      `CQ_BP_RNW(W)-1:0] free_count,
    // window settings, steady from the start to the commit
    output wire [      `CQ_BP_RNW(W)-1:0] rounds,
    output wire                           final_window,
    output wire [       `CQ_BP_LLR_W-1:0] llr_data,
    output wire [       `CQ_BP_LLR_W-1:0] llr_meas,
    output wire [      `CQ_BP_ITER_W-1:0] limit,
    output wire [     `CQ_BP_SCALE_W-1:0] scale,
    // engine
    output wire                           det_we,
    output wire [       `CQ_BP_RW(W)-1:0] det_round,
    output wire [`CQ_BP_CHECKS(CODE)-1:0] det_bits,
    output wire                           bp_start,
    input  wire                           bp_done,
    input  wire                           bp_converged,
    input  wire [      `CQ_BP_ITER_W-1:0] bp_iterations,
    // OSD order and eliminate
    output wire                           order_start,
    input  wire                           order_done,
    input  wire                           order_uncovered,
    input  wire [                    1:0] order_stop_reason,
    output wire                           elim_start,
    input  wire                           elim_done,
    input  wire                           elim_consistent,
    output wire                           sol_start,
    // commit
    input  wire                           commit_ready,
    output wire                           commit_start,
    output wire                           commit_source,
    output wire [    `CQ_BP_REASON_W-1:0] commit_reasons,
    output wire                           commit_converged,
    output wire                           commit_osd_ran,
    output wire [      `CQ_BP_ITER_W-1:0] commit_iterations,
    output wire [   `CQ_BP_SEGMENT_W-1:0] commit_segment,
    input  wire                           commit_done,
    input  wire [`CQ_BP_CHECKS(CODE)-1:0] carry,
    // status
    output wire                           busy,
    output wire                           osd_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_bp_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer M         = `CQ_BP_CHECKS(CODE);
  localparam integer RW        = `CQ_BP_RW(W);
  localparam integer RNW       = `CQ_BP_RNW(W);
  localparam integer CNTW      = `CQ_BP_CNTW(W, C);
  localparam integer LLR_W     = `CQ_BP_LLR_W;
  localparam integer ITER_W    = `CQ_BP_ITER_W;
  localparam integer SCALE_W   = `CQ_BP_SCALE_W;
  localparam integer REASON_W  = `CQ_BP_REASON_W;
  localparam integer SEGMENT_W = `CQ_BP_SEGMENT_W;

  localparam [2:0] S_IDLE   = 3'd0;
  localparam [2:0] S_LOAD   = 3'd1;
  localparam [2:0] S_BP     = 3'd2;
  localparam [2:0] S_ORDER  = 3'd3;
  localparam [2:0] S_ELIM   = 3'd4;
  localparam [2:0] S_WAIT   = 3'd5;
  localparam [2:0] S_COMMIT = 3'd6;
  // verilog_format: on

  reg     [          2:0] state_reg;
  reg     [      RNW-1:0] load_round_reg;
  reg     [      RNW-1:0] rounds_reg;
  reg                     final_reg;
  reg                     first_reg;
  reg     [SEGMENT_W-1:0] segment_reg;

  // ==========================================================================
  // Start rule
  // ==========================================================================
  // The lowest final slot among the first W decides a final window and its
  // round count. Without one, the window needs W rounds held.

  reg     [      RNW-1:0] found_rounds;
  reg                     found_final;
  wire                    start_now;

  integer                 slot;

  always @* begin
    found_rounds = W[RNW-1:0];
    found_final  = 1'b0;
    for (slot = W - 1; slot >= 0; slot = slot - 1) begin
      if (ring_final[slot]) begin
        found_rounds = slot[RNW-1:0] + 1'b1;
        found_final  = 1'b1;
      end
    end
  end

  assign start_now = (state_reg == S_IDLE) & (found_final | (ring_count >= W[CNTW-1:0]));

  // ==========================================================================
  // Load
  // ==========================================================================
  // Local round 0 is read in the start cycle and the rest follow one per
  // cycle. Rounds at or past R are written as zero without a ring read.

  wire          loading;
  wire [RW-1:0] load_round;
  wire          round_held;
  wire          carry_in;

  assign loading    = start_now | (state_reg == S_LOAD);
  assign load_round = start_now ? {RW{1'b0}} : load_round_reg[RW-1:0];
  assign round_held = start_now | (load_round_reg < rounds_reg);
  assign carry_in   = start_now & ~first_reg;

  assign rd_en      = loading & round_held;
  assign rd_index   = load_round;
  assign det_we     = loading;
  assign det_round  = load_round;
  assign det_bits   = rd_det ^ (carry & {M{carry_in}});

  // ==========================================================================
  // Sampled settings
  // ==========================================================================

  reg [  LLR_W-1:0] llr_data_reg;
  reg [  LLR_W-1:0] llr_meas_reg;
  reg [ ITER_W-1:0] limit_reg;
  reg [SCALE_W-1:0] scale_reg;
  reg               osd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      llr_data_reg <= {LLR_W{1'b0}};
      llr_meas_reg <= {LLR_W{1'b0}};
      limit_reg    <= {ITER_W{1'b0}};
      scale_reg    <= {SCALE_W{1'b0}};
      osd_reg      <= 1'b0;
    end else if (start_now) begin
      llr_data_reg <= cfg_llr_data;
      llr_meas_reg <= cfg_llr_meas;
      limit_reg    <= cfg_limit;
      scale_reg    <= cfg_scale;
      osd_reg      <= cfg_osd_enable;
    end
  end

  assign rounds       = rounds_reg;
  assign final_window = final_reg;
  assign llr_data     = llr_data_reg;
  assign llr_meas     = llr_meas_reg;
  assign limit        = limit_reg;
  assign scale        = scale_reg;

  // ==========================================================================
  // Outcome
  // ==========================================================================
  // The protocol flag can only sit on the closing round, which is the last
  // round a final window reads, so the flags of every read are ORed.

  reg                 bp_start_reg;
  reg                 order_start_reg;
  reg                 elim_start_reg;
  reg                 source_reg;
  reg                 converged_reg;
  reg                 osd_ran_reg;
  reg  [  ITER_W-1:0] iterations_reg;
  reg  [REASON_W-1:0] reasons_reg;

  wire                load_last;
  wire                bp_unconverged;
  wire                commit_now;
  wire                committed;

  assign load_last      = (state_reg == S_LOAD) & (load_round_reg == W[RNW-1:0] - 1'b1);
  assign bp_unconverged = (state_reg == S_BP) & bp_done & ~bp_converged;
  assign commit_now     = (state_reg == S_WAIT) & commit_ready;
  assign committed      = (state_reg == S_COMMIT) & commit_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= S_IDLE;
      load_round_reg  <= {RNW{1'b0}};
      rounds_reg      <= {RNW{1'b0}};
      final_reg       <= 1'b0;
      first_reg       <= 1'b1;
      segment_reg     <= {SEGMENT_W{1'b0}};
      bp_start_reg    <= 1'b0;
      order_start_reg <= 1'b0;
      elim_start_reg  <= 1'b0;
      source_reg      <= 1'b0;
      converged_reg   <= 1'b0;
      osd_ran_reg     <= 1'b0;
      iterations_reg  <= {ITER_W{1'b0}};
      reasons_reg     <= {REASON_W{1'b0}};
    end else begin
      bp_start_reg    <= load_last;
      order_start_reg <= bp_unconverged & osd_reg;
      elim_start_reg  <= (state_reg == S_ORDER) & order_done & ~order_uncovered;

      case (state_reg)
        S_IDLE: begin
          if (start_now) begin
            state_reg                    <= S_LOAD;
            load_round_reg               <= {{(RNW - 1) {1'b0}}, 1'b1};
            rounds_reg                   <= found_rounds;
            final_reg                    <= found_final;
            source_reg                   <= 1'b0;
            converged_reg                <= 1'b0;
            osd_ran_reg                  <= 1'b0;
            reasons_reg                  <= {REASON_W{1'b0}};
            reasons_reg[REASON_PROTOCOL] <= rd_protocol;
          end
        end

        S_LOAD: begin
          load_round_reg               <= load_round_reg + 1'b1;
          reasons_reg[REASON_PROTOCOL] <= reasons_reg[REASON_PROTOCOL] | rd_protocol;
          if (load_last) state_reg <= S_BP;
        end

        S_BP: begin
          if (bp_done) begin
            converged_reg  <= bp_converged;
            iterations_reg <= bp_iterations;
            if (bp_converged) begin
              state_reg <= S_WAIT;
            end else if (osd_reg) begin
              state_reg   <= S_ORDER;
              osd_ran_reg <= 1'b1;
            end else begin
              state_reg                       <= S_WAIT;
              reasons_reg[REASON_UNCONVERGED] <= 1'b1;
            end
          end
        end

        S_ORDER: begin
          if (order_done) begin
            if (!order_uncovered) begin
              state_reg <= S_ELIM;
            end else if (order_stop_reason == STOP_K) begin
              state_reg                   <= S_WAIT;
              reasons_reg[REASON_K_LIMIT] <= 1'b1;
            end else begin
              state_reg                     <= S_WAIT;
              reasons_reg[REASON_ROW_LIMIT] <= 1'b1;
            end
          end
        end

        S_ELIM: begin
          if (elim_done) begin
            state_reg <= S_WAIT;
            if (elim_consistent) begin
              source_reg <= 1'b1;
            end else begin
              reasons_reg[REASON_INCONSISTENT] <= 1'b1;
            end
          end
        end

        S_WAIT: begin
          if (commit_ready) state_reg <= S_COMMIT;
        end

        S_COMMIT: begin
          if (commit_done) begin
            state_reg   <= S_IDLE;
            first_reg   <= final_reg;
            segment_reg <= final_reg ? {SEGMENT_W{1'b0}} : segment_reg + 1'b1;
          end
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Hand-offs
  // ==========================================================================
  // The solution stream starts with the commit, which consumes it.

  assign bp_start          = bp_start_reg;
  assign order_start       = order_start_reg;
  assign elim_start        = elim_start_reg;
  assign sol_start         = commit_now & source_reg;

  assign commit_start      = commit_now;
  assign commit_source     = source_reg;
  assign commit_reasons    = reasons_reg;
  assign commit_converged  = converged_reg;
  assign commit_osd_ran    = osd_ran_reg;
  assign commit_iterations = iterations_reg;
  assign commit_segment    = segment_reg;

  // ==========================================================================
  // Frees and status
  // ==========================================================================

  assign free_valid        = committed;
  assign free_count        = final_reg ? rounds_reg : C[RNW-1:0];

  assign busy              = (state_reg != S_IDLE);
  assign osd_busy          = (state_reg == S_ORDER) | (state_reg == S_ELIM) | (source_reg & busy);

endmodule
