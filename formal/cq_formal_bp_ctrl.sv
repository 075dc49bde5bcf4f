// ============================================================================
// cq_formal_bp_ctrl.sv : syndrome ring and window control proof harness
// ============================================================================

`include "cq_bp_defs.vh"

module cq_formal_bp_ctrl #(
    parameter integer CODE       = 1,
    parameter integer CHECK_TYPE = 0,
    parameter integer W          = 2,
    parameter integer C          = 1
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_osd_enable,
    cfg_llr_data,
    cfg_llr_meas,
    cfg_limit,
    cfg_scale,
    s_syn_tvalid,
    s_syn_tdata,
    s_syn_tuser,
    s_syn_tlast,
    bp_done,
    bp_converged,
    bp_iterations,
    order_done,
    order_uncovered,
    order_stop_reason,
    elim_done,
    elim_consistent,
    sol_done,
    commit_ready,
    commit_done,
    carry
);

  // verilog_format: off
  localparam integer M         = `CQ_BP_CHECKS(CODE);
  localparam integer RING      = `CQ_BP_RING(W, C);
  localparam integer RW        = `CQ_BP_RW(W);
  localparam integer RNW       = `CQ_BP_RNW(W);
  localparam integer CNTW      = `CQ_BP_CNTW(W, C);
  localparam integer SLOT_W    = $clog2(RING);
  localparam integer LLR_W     = `CQ_BP_LLR_W;
  localparam integer ITER_W    = `CQ_BP_ITER_W;
  localparam integer SCALE_W   = `CQ_BP_SCALE_W;
  localparam integer REASON_W  = `CQ_BP_REASON_W;
  localparam integer SEGMENT_W = `CQ_BP_SEGMENT_W;
  localparam integer I_MAX     = `CQ_BP_ITER_MAX(CODE, W, `CQ_BP_KMAX_DEFAULT(CODE), `CQ_BP_EMAX_DEFAULT(CODE));
  // verilog_format: on

  // verilog_format: off
  input                clk;
  input                rst_n;
  input                cfg_enable;
  input                cfg_osd_enable;
  input  [  LLR_W-1:0] cfg_llr_data;
  input  [  LLR_W-1:0] cfg_llr_meas;
  input  [ ITER_W-1:0] cfg_limit;
  input  [SCALE_W-1:0] cfg_scale;
  input                s_syn_tvalid;
  input  [      M-1:0] s_syn_tdata;
  input                s_syn_tuser;
  input                s_syn_tlast;
  input                bp_done;
  input                bp_converged;
  input  [ ITER_W-1:0] bp_iterations;
  input                order_done;
  input                order_uncovered;
  input  [        1:0] order_stop_reason;
  input                elim_done;
  input                elim_consistent;
  input                sol_done;
  input                commit_ready;
  input                commit_done;
  input  [      M-1:0] carry;
  // verilog_format: on

  `include "cq_bp_code.vh"

  // ==========================================================================
  // Units under proof
  // ==========================================================================

  wire                 s_syn_tready;
  wire [     CNTW-1:0] ring_count;
  wire [        W-1:0] ring_final;
  wire                 rd_en;
  wire [       RW-1:0] rd_index;
  wire [        M-1:0] rd_det;
  wire                 rd_protocol;
  wire                 free_valid;
  wire [      RNW-1:0] free_count;
  wire                 ev_round;
  wire                 ev_protocol;
  wire [      RNW-1:0] rounds;
  wire                 final_window;
  wire [    LLR_W-1:0] llr_data;
  wire [    LLR_W-1:0] llr_meas;
  wire [   ITER_W-1:0] limit;
  wire [  SCALE_W-1:0] scale;
  wire                 det_we;
  wire [       RW-1:0] det_round;
  wire [        M-1:0] det_bits;
  wire                 bp_start;
  wire                 order_start;
  wire                 elim_start;
  wire                 sol_start;
  wire                 commit_start;
  wire                 commit_source;
  wire [ REASON_W-1:0] commit_reasons;
  wire                 commit_converged;
  wire                 commit_osd_ran;
  wire [   ITER_W-1:0] commit_iterations;
  wire [SEGMENT_W-1:0] commit_segment;
  wire                 window_busy;
  wire                 osd_busy;

  cq_bp_ingest #(
      .CODE(CODE),
      .W   (W),
      .C   (C)
  ) ingest (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_enable  (cfg_enable),
      .s_syn_tvalid(s_syn_tvalid),
      .s_syn_tready(s_syn_tready),
      .s_syn_tdata (s_syn_tdata),
      .s_syn_tuser (s_syn_tuser),
      .s_syn_tlast (s_syn_tlast),
      .ring_count  (ring_count),
      .ring_final  (ring_final),
      .rd_en       (rd_en),
      .rd_index    (rd_index),
      .rd_det      (rd_det),
      .rd_protocol (rd_protocol),
      .free_valid  (free_valid),
      .free_count  (free_count),
      .ev_round    (ev_round),
      .ev_protocol (ev_protocol)
  );

  cq_bp_window #(
      .CODE      (CODE),
      .CHECK_TYPE(CHECK_TYPE),
      .W         (W),
      .C         (C)
  ) window (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_osd_enable   (cfg_osd_enable),
      .cfg_llr_data     (cfg_llr_data),
      .cfg_llr_meas     (cfg_llr_meas),
      .cfg_limit        (cfg_limit),
      .cfg_scale        (cfg_scale),
      .ring_count       (ring_count),
      .ring_final       (ring_final),
      .rd_en            (rd_en),
      .rd_index         (rd_index),
      .rd_det           (rd_det),
      .rd_protocol      (rd_protocol),
      .free_valid       (free_valid),
      .free_count       (free_count),
      .rounds           (rounds),
      .final_window     (final_window),
      .llr_data         (llr_data),
      .llr_meas         (llr_meas),
      .limit            (limit),
      .scale            (scale),
      .det_we           (det_we),
      .det_round        (det_round),
      .det_bits         (det_bits),
      .bp_start         (bp_start),
      .bp_done          (bp_done),
      .bp_converged     (bp_converged),
      .bp_iterations    (bp_iterations),
      .order_start      (order_start),
      .order_done       (order_done),
      .order_uncovered  (order_uncovered),
      .order_stop_reason(order_stop_reason),
      .elim_start       (elim_start),
      .elim_done        (elim_done),
      .elim_consistent  (elim_consistent),
      .sol_start        (sol_start),
      .commit_ready     (commit_ready),
      .commit_start     (commit_start),
      .commit_source    (commit_source),
      .commit_reasons   (commit_reasons),
      .commit_converged (commit_converged),
      .commit_osd_ran   (commit_osd_ran),
      .commit_iterations(commit_iterations),
      .commit_segment   (commit_segment),
      .commit_done      (commit_done),
      .carry            (carry),
      .busy             (window_busy),
      .osd_busy         (osd_busy)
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
  // Shadow of the ring
  // ==========================================================================
  // Occupancy, final and protocol flags of every held round, kept from the
  // handshake and the frees alone.

  reg  [SLOT_W-1:0] head_reg;
  reg  [SLOT_W-1:0] tail_reg;
  reg  [  CNTW-1:0] held_reg;
  reg  [  RING-1:0] final_flag_reg;
  reg  [  RING-1:0] protocol_flag_reg;

  wire              accept = s_syn_tvalid & s_syn_tready;
  wire              closing = s_syn_tuser | s_syn_tlast;
  wire              mismatch = s_syn_tuser ^ s_syn_tlast;

  function [SLOT_W-1:0] slot_at;
    input [SLOT_W-1:0] base;
    input integer offset;
    begin
      slot_at = (base + offset) % RING;
    end
  endfunction

  // held final and protocol flags by position from the oldest round
  reg     [  W-1:0] held_final;
  reg     [  W-1:0] held_protocol;
  reg     [RNW-1:0] first_final;
  reg               any_final;
  reg               closing_protocol;
  integer           view;

  always @(*) begin
    held_final       = {W{1'b0}};
    held_protocol    = {W{1'b0}};
    first_final      = W[RNW-1:0];
    any_final        = 1'b0;
    closing_protocol = 1'b0;
    for (view = W - 1; view >= 0; view = view - 1) begin
      held_final[view]    = (view < held_reg) & final_flag_reg[slot_at(head_reg, view)];
      held_protocol[view] = (view < held_reg) & protocol_flag_reg[slot_at(head_reg, view)];
      if (held_final[view]) begin
        first_final      = view + 1;
        any_final        = 1'b1;
        closing_protocol = held_protocol[view];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {SLOT_W{1'b0}};
      tail_reg <= {SLOT_W{1'b0}};
      held_reg <= {CNTW{1'b0}};
    end else begin
      if (accept) begin
        tail_reg                    <= slot_at(tail_reg, 1);
        final_flag_reg[tail_reg]    <= closing;
        protocol_flag_reg[tail_reg] <= mismatch;
      end
      if (free_valid) head_reg <= slot_at(head_reg, free_count);
      held_reg <= held_reg + accept - (free_valid ? free_count : {RNW{1'b0}});
    end
  end

  // ==========================================================================
  // Window tracking
  // ==========================================================================
  // A window starts in the cycle in which it reads its local round 0. The
  // harness samples at the start what the window must be, from its own
  // shadow, and follows the steps of the window from the port pulses.

  wire                 window_start = rd_en & (rd_index == {RW{1'b0}});

  reg                  in_flight_reg;
  reg                  unfreed_reg;
  reg                  first_reg;
  reg  [SEGMENT_W-1:0] segment_reg;
  reg  [      RNW-1:0] expect_rounds_reg;
  reg                  expect_final_reg;
  reg                  expect_protocol_reg;
  reg                  osd_reg;
  reg  [    LLR_W-1:0] llr_data_reg;
  reg  [    LLR_W-1:0] llr_meas_reg;
  reg  [   ITER_W-1:0] limit_reg;
  reg  [  SCALE_W-1:0] scale_reg;
  reg                  committing_reg;
  reg                  committed_reg;

  // steps of the window and the results the stubs returned
  reg                  bp_busy_reg;
  reg                  bp_ended_reg;
  reg                  converged_reg;
  reg  [   ITER_W-1:0] iterations_reg;
  reg                  order_busy_reg;
  reg                  order_ended_reg;
  reg                  uncovered_reg;
  reg  [          1:0] stop_reg;
  reg                  elim_busy_reg;
  reg                  elim_ended_reg;
  reg                  consistent_reg;
  reg                  sol_busy_reg;
  reg                  sol_ended_reg;
  reg                  commit_source_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg   <= 1'b0;
      unfreed_reg     <= 1'b0;
      first_reg       <= 1'b1;
      segment_reg     <= {SEGMENT_W{1'b0}};
      committing_reg  <= 1'b0;
      committed_reg   <= 1'b0;
      bp_busy_reg     <= 1'b0;
      bp_ended_reg    <= 1'b0;
      order_busy_reg  <= 1'b0;
      order_ended_reg <= 1'b0;
      elim_busy_reg   <= 1'b0;
      elim_ended_reg  <= 1'b0;
      sol_busy_reg    <= 1'b0;
      sol_ended_reg   <= 1'b0;
    end else begin
      if (window_start) begin
        in_flight_reg       <= 1'b1;
        expect_rounds_reg   <= first_final;
        expect_final_reg    <= any_final;
        expect_protocol_reg <= closing_protocol;
        osd_reg             <= cfg_osd_enable;
        llr_data_reg        <= cfg_llr_data;
        llr_meas_reg        <= cfg_llr_meas;
        limit_reg           <= cfg_limit;
        scale_reg           <= cfg_scale;
        committed_reg       <= 1'b0;
        bp_ended_reg        <= 1'b0;
        order_ended_reg     <= 1'b0;
        elim_ended_reg      <= 1'b0;
        sol_ended_reg       <= 1'b0;
      end

      if (bp_start) bp_busy_reg <= 1'b1;
      if (bp_done) begin
        bp_busy_reg    <= 1'b0;
        bp_ended_reg   <= 1'b1;
        converged_reg  <= bp_converged;
        iterations_reg <= bp_iterations;
      end
      if (order_start) order_busy_reg <= 1'b1;
      if (order_done) begin
        order_busy_reg  <= 1'b0;
        order_ended_reg <= 1'b1;
        uncovered_reg   <= order_uncovered;
        stop_reg        <= order_stop_reason;
      end
      if (elim_start) elim_busy_reg <= 1'b1;
      if (elim_done) begin
        elim_busy_reg  <= 1'b0;
        elim_ended_reg <= 1'b1;
        consistent_reg <= elim_consistent;
      end
      if (sol_start) sol_busy_reg <= 1'b1;
      if (sol_done) begin
        sol_busy_reg  <= 1'b0;
        sol_ended_reg <= 1'b1;
      end
      if (commit_start) begin
        committing_reg    <= 1'b1;
        commit_source_reg <= commit_source;
      end
      if (commit_done) begin
        committing_reg <= 1'b0;
        committed_reg  <= 1'b1;
        in_flight_reg  <= 1'b0;
        unfreed_reg    <= 1'b1;
        first_reg      <= final_window;
        segment_reg    <= final_window ? {SEGMENT_W{1'b0}} : segment_reg + 1'b1;
      end
      if (free_valid) unfreed_reg <= 1'b0;
    end
  end

  // ==========================================================================
  // Stub rules
  // ==========================================================================
  // The engine, OSD and commit units are free inputs that keep their own
  // port rules: each done follows its start, BP results hold from done to
  // the next start, the stream ends only after sol_start, a commit with the
  // OSD source ends after the stream, and commit_ready stays high once set
  // until the commit starts.

  reg              converged_hold;
  reg [ITER_W-1:0] iterations_hold;
  reg              ready_hold;

  always @(posedge clk) begin
    converged_hold  <= bp_converged;
    iterations_hold <= bp_iterations;
    ready_hold      <= rst_n & commit_ready & ~commit_start;
  end

  always @(*) begin
    if (!rst_n) begin
      assume (!bp_done && !order_done && !elim_done && !sol_done && !commit_done);
    end else begin
      assume (cfg_llr_data != {LLR_W{1'b0}} && cfg_llr_meas != {LLR_W{1'b0}});
      assume (cfg_limit >= 1 && cfg_limit <= I_MAX);
      assume (cfg_scale <= 4);
      if (bp_done) assume (bp_busy_reg);
      if (bp_done) assume (bp_iterations >= 1 && bp_iterations <= limit_reg);
      if (bp_ended_reg && !bp_done && !bp_start) begin
        assume (bp_converged == converged_hold);
        assume (bp_iterations == iterations_hold);
      end
      if (order_done) assume (order_busy_reg);
      if (order_done) assume (order_stop_reason != 2'd3);
      if (elim_done) assume (elim_busy_reg);
      if (sol_done) assume (sol_busy_reg);
      if (committing_reg) assume (!commit_ready);
      if (ready_hold) assume (commit_ready);
      if (commit_done) assume (committing_reg && (!commit_source_reg || sol_ended_reg));
    end
  end

  // ==========================================================================
  // Ring safety
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!s_syn_tready);
    end else begin
      assert (ring_count <= RING);
      assert (ring_count == held_reg);
      if (s_syn_tready) assert (held_reg < RING);
      assert (s_syn_tready == (cfg_enable && held_reg < RING));
      assert (ev_round == accept);
      assert (ev_protocol == (accept && mismatch));
      assert (ring_final == held_final);
      if (rd_en) assert (rd_index < held_reg);
      if (free_valid) begin
        assert (free_count >= 1 && free_count <= held_reg);
        assert (unfreed_reg || commit_done);
        assert (free_count == (expect_final_reg ? expect_rounds_reg : C));
        // the final round leaves with the final window and only with it
        if (!expect_final_reg) assert (held_final[C-1:0] == {C{1'b0}});
        if (expect_final_reg) assert (held_final[expect_rounds_reg-1]);
      end
    end
  end

  // ==========================================================================
  // Window order
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (window_start) begin
        assert (!in_flight_reg);
        assert (!unfreed_reg);
        // the last round of the window is held
        assert (any_final || held_reg >= W);
      end

      // rounds, final flag and settings steady from the start to the commit
      if (in_flight_reg && !window_start) begin
        assert (rounds == expect_rounds_reg);
        assert (final_window == expect_final_reg);
        assert (llr_data == llr_data_reg);
        assert (llr_meas == llr_meas_reg);
        assert (limit == limit_reg);
        assert (scale == scale_reg);
      end

      // steps only inside a window, each to an idle unit, in order
      if (bp_start) assert (in_flight_reg && !bp_busy_reg && !bp_ended_reg);
      if (order_start) begin
        assert (in_flight_reg && bp_ended_reg && !converged_reg && osd_reg);
        assert (!order_busy_reg && !order_ended_reg);
      end
      if (elim_start) begin
        assert (in_flight_reg && order_ended_reg && !uncovered_reg);
        assert (!elim_busy_reg && !elim_ended_reg);
      end
      if (sol_start) begin
        assert (elim_ended_reg && consistent_reg);
        assert (!sol_busy_reg && !sol_ended_reg);
      end

      // the commit of the window, once, with the outcome of its steps
      if (commit_start) begin
        assert (in_flight_reg && !committing_reg && !committed_reg && commit_ready);
        assert (bp_ended_reg && !bp_busy_reg && !order_busy_reg && !elim_busy_reg);
        assert (commit_segment == segment_reg);
        if (first_reg) assert (commit_segment == {SEGMENT_W{1'b0}});
        assert (commit_source == (elim_ended_reg && consistent_reg));
        assert (commit_converged == converged_reg);
        assert (commit_iterations == iterations_reg);
        assert (commit_osd_ran == (!converged_reg && osd_reg));
        assert (commit_reasons[REASON_UNCONVERGED] == (!converged_reg && !osd_reg));
        assert (commit_reasons[REASON_INCONSISTENT] == (elim_ended_reg && !consistent_reg));
        assert (commit_reasons[REASON_K_LIMIT] ==
                (order_ended_reg && uncovered_reg && stop_reg == STOP_K));
        assert (commit_reasons[REASON_ROW_LIMIT] ==
                (order_ended_reg && uncovered_reg && stop_reg != STOP_K));
        assert (commit_reasons[REASON_PROTOCOL] == expect_protocol_reg);
        if (!converged_reg && osd_reg) assert (order_ended_reg);
        if (order_ended_reg && !uncovered_reg) assert (elim_ended_reg);
        if (commit_source) assert (sol_start || sol_busy_reg || sol_ended_reg);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cover (ring_count == RING && s_syn_tvalid);
      cover (commit_done && final_window && rounds < W);
      cover (commit_done && final_window && segment_reg == 2);
      cover (commit_done && commit_source_reg && !first_reg);
      cover (commit_done && commit_reasons[REASON_INCONSISTENT]);
      cover (ring_count == RING && in_flight_reg && !commit_ready && segment_reg != 0);
    end
  end

endmodule
