// ============================================================================
// cq_bp_commit_checker.sv : segment beats and commit handshake rules
// ============================================================================

module cq_bp_commit_checker #(
    parameter int M = 72
) (
    input logic         clk,
    input logic         rst_n,
    input logic         ready,
    input logic         start,
    input logic         source,
    input logic         final_window,
    input logic         done,
    input logic [M-1:0] carry,
    input logic         busy,
    input logic         sol_valid,
    input logic         sol_done,
    input logic         m_frame_tvalid,
    input logic         m_frame_tready,
    input logic [ 31:0] m_frame_tdata,
    input logic         m_frame_tlast,
    input logic         ev_segment,
    input logic         ev_valid,
    input logic         ev_converged,
    input logic         ev_osd_ran,
    input logic [  4:0] ev_reasons,
    input logic [  5:0] ev_iterations
);

  localparam int N = 2 * M;
  localparam int F = (N + 31) / 32;
  localparam int BEAT_W = $clog2(F + 2);
  localparam int TAIL_W = 32 * F - N;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic accept;
  logic status_accept;

  assign accept        = m_frame_tvalid & m_frame_tready;
  assign status_accept = accept & m_frame_tlast;

  // ==========================================================================
  // Stream rules
  // ==========================================================================

  a_valid_known :
  assert property (!$isunknown(m_frame_tvalid))
  else $error("m_frame_tvalid is unknown outside reset");

  a_valid_held :
  assert property (m_frame_tvalid && !m_frame_tready |=> m_frame_tvalid)
  else $error("m_frame_tvalid dropped before it was accepted");

  a_payload_known :
  assert property (m_frame_tvalid |-> !$isunknown({m_frame_tdata, m_frame_tlast}))
  else $error("m_frame payload is unknown while valid");

  a_payload_stable :
  assert property (m_frame_tvalid && !m_frame_tready |=> $stable({m_frame_tdata, m_frame_tlast}))
  else $error("m_frame payload changed while stalled");

  a_valid_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_frame_tvalid)
  else $error("m_frame_tvalid high in reset");

  // ==========================================================================
  // Segment shape
  // ==========================================================================

  // Beats of the open segment, and the OR of its data words
  logic [BEAT_W-1:0] beat_count;
  logic              data_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
      data_seen  <= 1'b0;
    end else if (accept) begin
      beat_count <= m_frame_tlast ? '0 : beat_count + 1'b1;
      data_seen  <= m_frame_tlast ? 1'b0 : (data_seen | (|m_frame_tdata));
    end
  end

  a_last_on_status_beat :
  assert property (accept |-> (m_frame_tlast == (beat_count == F[BEAT_W-1:0])))
  else $error("segment of other than %0d beats, or tlast off the status beat", F + 1);

  a_tail_zero :
  assert property (accept && beat_count == F[BEAT_W-1:0] - 1'b1 |-> m_frame_tdata[31-:TAIL_W] == '0)
  else $error("frame bits past the last qubit are set");

  a_invalid_frame_zero :
  assert property (status_accept && !m_frame_tdata[12] |-> !data_seen && m_frame_tdata[11:0] == '0)
  else $error("invalid segment with a nonzero frame delta or flips");

  a_valid_field :
  assert property (status_accept |-> m_frame_tdata[12] == (m_frame_tdata[20:16] == '0))
  else $error("status valid bit disagrees with its reason bits");

  a_iterations_range :
  assert property (status_accept |-> m_frame_tdata[26:21] != '0)
  else $error("status beat with zero iterations");

  // ==========================================================================
  // Segment events
  // ==========================================================================

  a_event_on_status :
  assert property (ev_segment == status_accept)
  else $error("ev_segment is not the status beat acceptance");

  a_event_fields :
  assert property (ev_segment |-> ev_valid == m_frame_tdata[12] &&
                   ev_converged == m_frame_tdata[14] && ev_osd_ran == m_frame_tdata[15] &&
                   ev_reasons == m_frame_tdata[20:16] && ev_iterations == m_frame_tdata[26:21])
  else $error("segment event fields differ from the status beat");

  // ==========================================================================
  // Window control handshake
  // ==========================================================================

  logic pending;

  always_ff @(posedge clk) begin
    if (!rst_n) pending <= 1'b0;
    else if (start) pending <= 1'b1;
    else if (done) pending <= 1'b0;
  end

  a_start_when_ready :
  assert property (start |-> ready && !pending)
  else $error("commit started while not ready");

  a_done_after_start :
  assert property (done |-> pending)
  else $error("commit done without a start");

  a_ready_means_idle :
  assert property (ready |-> !busy && !m_frame_tvalid && !pending)
  else $error("ready while beats wait or a commit runs");

  a_busy_is_valid :
  assert property (busy == m_frame_tvalid)
  else $error("busy differs from m_frame_tvalid");

  a_beats_after_done :
  assert property (done |-> m_frame_tvalid && beat_count == '0)
  else $error("done without the first beat of a fresh segment");

  // Commit bound: with every beat accepted when offered, the status beat
  // leaves within F + 9 cycles of the start, or of the end of the solution
  // stream when that comes later.
  localparam int BOUND = F + 9;

  logic       bound_live;
  logic       bound_waiting;
  logic       bound_stalled;
  logic [7:0] bound_count;
  logic       stream_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || done) stream_seen <= 1'b0;
    else if (sol_done) stream_seen <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_live    <= 1'b0;
      bound_waiting <= 1'b0;
      bound_stalled <= 1'b0;
      bound_count   <= '0;
    end else if (start) begin
      bound_live    <= 1'b1;
      bound_waiting <= source && !stream_seen && !sol_done;
      bound_stalled <= 1'b0;
      bound_count   <= 8'd1;
    end else if (bound_live) begin
      if (status_accept) bound_live <= 1'b0;
      if (sol_done) bound_waiting <= 1'b0;
      if (m_frame_tvalid && !m_frame_tready) bound_stalled <= 1'b1;
      if (bound_waiting || sol_done) bound_count <= 8'd1;
      else if (bound_count != '1) bound_count <= bound_count + 8'd1;
    end
  end

  a_stream_closed :
  assert property (stream_seen |-> !sol_valid)
  else $error("solution column after the end of the stream");

  a_commit_bound :
  assert property (bound_live && !bound_waiting && !bound_stalled && !status_accept |->
                   bound_count < 8'(BOUND))
  else $error("status beat later than %0d cycles after the commit start", BOUND);

  // ==========================================================================
  // Carry
  // ==========================================================================

  logic final_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) final_pending <= 1'b0;
    else if (start) final_pending <= final_window;
  end

  a_carry_cleared_after_final :
  assert property (done && final_pending |-> carry == '0)
  else $error("carry not cleared after a final window");

  // The first cycle after a reset compares with the value from before it
  a_carry_changes_at_done :
  assert property (!$past(!rst_n) && $changed(carry) |-> done)
  else $error("carry changed outside a commit");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_bp_commit_stalled_status :
  cover property (m_frame_tvalid && m_frame_tlast && !m_frame_tready);

  c_bp_commit_invalid_segment :
  cover property (status_accept && !m_frame_tdata[12]);

  c_bp_commit_osd :
  cover property (start && source);

  c_bp_commit_stream_before_start :
  cover property (sol_done ##[1:8] start && source);

endmodule
