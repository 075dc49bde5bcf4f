// ============================================================================
// cq_bp_commit.v : BP+OSD frame delta, logical flips, carry and segment beats
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bp_commit #(
    parameter integer CODE       = 0,
    parameter integer CHECK_TYPE = 0,
    parameter integer W          = `CQ_BP_W_DEFAULT(CODE),
    parameter integer C          = `CQ_BP_C_DEFAULT(CODE)
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // window control
    output wire                                   ready,
    input  wire                                   start,
    input  wire                                   source,
    input  wire [              `CQ_BP_RNW(W)-1:0] rounds,
    input  wire                                   final_window,
    input  wire [            `CQ_BP_REASON_W-1:0] reasons,
    input  wire                                   converged,
    input  wire                                   osd_ran,
    input  wire [              `CQ_BP_ITER_W-1:0] iterations,
    input  wire [           `CQ_BP_SEGMENT_W-1:0] segment,
    output wire                                   done,
    output wire [        `CQ_BP_CHECKS(CODE)-1:0] carry,
    output wire                                   busy,
    // engine decisions
    input  wire [W * `CQ_BP_ROUND_VARS(CODE)-1:0] decisions,
    // OSD solution stream
    input  wire                                   sol_valid,
    input  wire [         `CQ_BP_VW(CODE, W)-1:0] sol_var,
    input  wire                                   sol_done,
    // frame stream
    output wire                                   m_frame_tvalid,
    input  wire                                   m_frame_tready,
    output wire [                           31:0] m_frame_tdata,
    output wire                                   m_frame_tlast,
    // segment events
    output wire                                   ev_segment,
    output wire                                   ev_valid,
    output wire                                   ev_converged,
    output wire                                   ev_osd_ran,
    output wire [            `CQ_BP_REASON_W-1:0] ev_reasons,
    output wire [              `CQ_BP_ITER_W-1:0] ev_iterations
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_bp_code.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "cq_bp_logicals.vh"

  // verilog_format: off
  localparam integer  M           = BP_CHECKS;
  localparam integer  N           = BP_QUBITS;
  localparam integer  V           = BP_ROUND_VARS;
  localparam integer  F           = `CQ_BP_FRAME_WORDS(CODE);
  localparam integer  L           = BP_LOGICAL_COUNT;
  localparam integer  RW          = `CQ_BP_RW(W);
  localparam integer  RNW         = `CQ_BP_RNW(W);
  localparam integer  VW          = `CQ_BP_VW(CODE, W);
  localparam integer  JW          = $clog2(V);
  localparam integer  WORD_W      = 32;
  localparam integer  PADDED_W    = F * WORD_W;
  localparam integer  BUFFER_W    = (F + 1) * WORD_W;
  localparam integer  BEAT_W      = $clog2(F + 2);
  localparam integer  REASON_W    = `CQ_BP_REASON_W;
  localparam integer  ITER_W      = `CQ_BP_ITER_W;
  localparam integer  SEG_W       = `CQ_BP_SEGMENT_W;
  localparam integer  LAST_ROUND  = C - 1;
  localparam [RW-1:0] LAST_COMMIT = LAST_ROUND[RW-1:0];
  // verilog_format: on

  // verilog_format: off
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_WAIT = 2'd1;
  localparam [1:0] STATE_FOLD = 2'd2;
  localparam [1:0] STATE_LOAD = 2'd3;
  // verilog_format: on

  // ==========================================================================
  // Solution stream
  // ==========================================================================

  // The stream is folded as it arrives into the rounds below C, the rounds
  // from C on and the carry, so it can run before or after start. The
  // accumulators are cleared when the segment is loaded.
  reg                 sol_a_valid_reg;
  reg                 sol_a_done_reg;
  reg     [   VW-1:0] sol_a_var_reg;
  reg                 sol_b_valid_reg;
  reg                 sol_b_done_reg;
  reg     [   RW-1:0] sol_b_round_reg;
  reg     [   JW-1:0] sol_b_index_reg;
  reg     [    N-1:0] sol_low_reg;
  reg     [    N-1:0] sol_high_reg;
  reg     [    M-1:0] sol_carry_reg;
  reg                 sol_complete_reg;
  wire    [    W-1:1] sol_above;
  reg     [   RW-1:0] sol_round;
  wire    [W*JW-1:JW] sol_bases;
  reg     [   JW-1:0] sol_base;
  wire    [   JW-1:0] sol_offset;
  wire                sol_is_data;
  wire    [   JW-1:0] sol_check;
  wire                consume;

  integer             round;
  integer             qubit;
  integer             check;

  // round of the variable by comparison with the round boundaries
  genvar boundary;
  generate
    for (boundary = 1; boundary < W; boundary = boundary + 1) begin : g_boundary
      localparam integer BASE = boundary * V;
      assign sol_above[boundary]        = (sol_a_var_reg >= BASE[VW-1:0]);
      assign sol_bases[boundary*JW+:JW] = BASE[JW-1:0];
    end
  endgenerate

  always @(*) begin
    sol_round = {RW{1'b0}};
    sol_base  = {JW{1'b0}};
    for (round = 1; round < W; round = round + 1) begin
      if (sol_above[round]) begin
        sol_round = round[RW-1:0];
        sol_base  = sol_bases[round*JW+:JW];
      end
    end
  end

  // the offset is below V, so its low JW bits are enough
  assign sol_offset = sol_a_var_reg[JW-1:0] - sol_base;

  always @(posedge clk) begin
    if (!rst_n) begin
      sol_a_valid_reg <= 1'b0;
      sol_a_done_reg  <= 1'b0;
      sol_b_valid_reg <= 1'b0;
      sol_b_done_reg  <= 1'b0;
    end else begin
      sol_a_valid_reg <= sol_valid;
      sol_a_done_reg  <= sol_done;
      sol_b_valid_reg <= sol_a_valid_reg;
      sol_b_done_reg  <= sol_a_done_reg;
    end
  end

  always @(posedge clk) begin
    if (sol_valid) begin
      sol_a_var_reg <= sol_var;
    end
    if (sol_a_valid_reg) begin
      sol_b_round_reg <= sol_round;
      sol_b_index_reg <= sol_offset;
    end
  end

  assign sol_is_data = (sol_b_index_reg < N[JW-1:0]);
  assign sol_check   = sol_b_index_reg - N[JW-1:0];

  always @(posedge clk) begin
    if (!rst_n || consume) begin
      sol_low_reg      <= {N{1'b0}};
      sol_high_reg     <= {N{1'b0}};
      sol_carry_reg    <= {M{1'b0}};
      sol_complete_reg <= 1'b0;
    end else begin
      if (sol_b_valid_reg) begin
        for (qubit = 0; qubit < N; qubit = qubit + 1) begin
          if (sol_b_index_reg == qubit[JW-1:0]) begin
            if (sol_b_round_reg < C[RW-1:0]) begin
              sol_low_reg[qubit] <= ~sol_low_reg[qubit];
            end else begin
              sol_high_reg[qubit] <= ~sol_high_reg[qubit];
            end
          end
        end
        for (check = 0; check < M; check = check + 1) begin
          if (!sol_is_data && sol_check == check[JW-1:0] && sol_b_round_reg == LAST_COMMIT) begin
            sol_carry_reg[check] <= 1'b1;
          end
        end
      end
      if (sol_b_done_reg) begin
        sol_complete_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  reg  [         1:0] state_reg;
  reg                 source_reg;
  reg                 final_reg;
  reg  [     RNW-1:0] rounds_reg;
  reg  [REASON_W-1:0] reasons_reg;
  reg                 converged_reg;
  reg                 osd_ran_reg;
  reg  [  ITER_W-1:0] iterations_reg;
  reg  [   SEG_W-1:0] segment_reg;
  reg                 done_reg;
  reg                 out_busy_reg;
  wire                segment_ok;

  assign segment_ok = ~|reasons_reg;
  assign consume    = (state_reg == STATE_LOAD) & ~out_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= consume;
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= source ? STATE_WAIT : STATE_FOLD;
          end
        end
        STATE_WAIT: begin
          if (sol_complete_reg) begin
            state_reg <= STATE_FOLD;
          end
        end
        STATE_FOLD: begin
          state_reg <= STATE_LOAD;
        end
        default: begin
          if (consume) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && start) begin
      source_reg     <= source;
      final_reg      <= final_window;
      rounds_reg     <= rounds;
      reasons_reg    <= reasons;
      converged_reg  <= converged;
      osd_ran_reg    <= osd_ran;
      iterations_reg <= iterations;
      segment_reg    <= segment;
    end
  end

  // ==========================================================================
  // Frame delta and carry
  // ==========================================================================

  // The engine holds its decisions from its done to its next start, which
  // comes after this unit's done, so they are read in the fold cycle.
  reg [W-1:0] round_commit;
  reg [N-1:0] engine_frame;
  reg [M-1:0] engine_carry;
  reg [N-1:0] fold_frame;
  reg [M-1:0] fold_carry;
  reg [N-1:0] frame_reg;
  reg [M-1:0] carry_next_reg;
  reg [M-1:0] carry_reg;

  always @(*) begin
    for (round = 0; round < W; round = round + 1) begin
      round_commit[round] = final_reg ? (round < rounds_reg) : (round < C);
    end
  end

  always @(*) begin
    engine_frame = {N{1'b0}};
    for (round = 0; round < W; round = round + 1) begin
      engine_frame = engine_frame ^ (decisions[round*V+:N] & {N{round_commit[round]}});
    end
    engine_carry = decisions[(C-1)*V+N+:M];
  end

  always @(*) begin
    if (source_reg) begin
      fold_frame = sol_low_reg ^ (sol_high_reg & {N{final_reg}});
      fold_carry = sol_carry_reg;
    end else begin
      fold_frame = engine_frame;
      fold_carry = engine_carry;
    end
  end

  // invalid segments leave with a zero frame but still pass their carry on
  always @(posedge clk) begin
    if (state_reg == STATE_FOLD) begin
      frame_reg      <= fold_frame & {N{segment_ok}};
      carry_next_reg <= fold_carry & {M{~final_reg}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_reg <= {M{1'b0}};
    end else if (consume) begin
      carry_reg <= carry_next_reg;
    end
  end

  // ==========================================================================
  // Logical flips and status word
  // ==========================================================================

  wire [     L-1:0] flips;
  reg  [WORD_W-1:0] status_word;

  genvar logical;
  generate
    for (logical = 0; logical < L; logical = logical + 1) begin : g_flip
      localparam [BP_LOGICAL_WIDTH-1:0] ROW = bp_logical(logical);
      assign flips[logical] = ^(frame_reg & ROW[N-1:0]);
    end
  endgenerate

  always @(*) begin
    status_word                         = {WORD_W{1'b0}};
    status_word[ST_FLIPS_LO+:L]         = flips;
    status_word[ST_VALID]               = segment_ok;
    status_word[ST_LAST]                = final_reg;
    status_word[ST_CONVERGED]           = converged_reg;
    status_word[ST_OSD_RAN]             = osd_ran_reg;
    status_word[ST_REASON_LO+:REASON_W] = reasons_reg;
    status_word[ST_ITER_LO+:ITER_W]     = iterations_reg;
    status_word[ST_SEGMENT_LO+:SEG_W]   = segment_reg;
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================

  // The beats leave from the low word of a shift register, so the stream
  // is driven straight from flops.
  reg  [BUFFER_W-1:0] buffer_reg;
  reg  [  BEAT_W-1:0] beat_reg;
  wire                accept;
  wire                status_accept;

  assign accept        = out_busy_reg & m_frame_tready;
  assign status_accept = accept & (beat_reg == F[BEAT_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_busy_reg <= 1'b0;
      beat_reg     <= {BEAT_W{1'b0}};
    end else if (consume) begin
      out_busy_reg <= 1'b1;
      beat_reg     <= {BEAT_W{1'b0}};
    end else if (accept) begin
      out_busy_reg <= ~status_accept;
      beat_reg     <= beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (consume) begin
      buffer_reg <= {status_word, {(PADDED_W - N) {1'b0}}, frame_reg};
    end else if (accept) begin
      buffer_reg <= {{WORD_W{1'b0}}, buffer_reg[BUFFER_W-1:WORD_W]};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign ready          = (state_reg == STATE_IDLE) & ~out_busy_reg;
  assign done           = done_reg;
  assign carry          = carry_reg;
  assign busy           = out_busy_reg;

  assign m_frame_tvalid = out_busy_reg & rst_n;
  assign m_frame_tdata  = buffer_reg[WORD_W-1:0];
  assign m_frame_tlast  = (beat_reg == F[BEAT_W-1:0]);

  assign ev_segment     = status_accept & rst_n;
  assign ev_valid       = buffer_reg[ST_VALID];
  assign ev_converged   = buffer_reg[ST_CONVERGED];
  assign ev_osd_ran     = buffer_reg[ST_OSD_RAN];
  assign ev_reasons     = buffer_reg[ST_REASON_LO+:REASON_W];
  assign ev_iterations  = buffer_reg[ST_ITER_LO+:ITER_W];

endmodule
