// ============================================================================
// cq_seq_frame_checker.sv : frame tracker queue, join and result assertions
// ============================================================================

module cq_seq_frame_checker #(
    parameter integer D = 17
) (
    input logic        clk,
    input logic        rst_n,
    // frame streams
    input logic        s_frame_x_tvalid,
    input logic        s_frame_x_tready,
    input logic [31:0] s_frame_x_tdata,
    input logic        s_frame_x_tlast,
    input logic        s_frame_z_tvalid,
    input logic        s_frame_z_tready,
    input logic [31:0] s_frame_z_tdata,
    input logic        s_frame_z_tlast,
    // raw logicals
    input logic        raw_valid,
    input logic        result_joined,
    // experiment results
    input logic        m_result_tvalid,
    input logic        m_result_tready,
    input logic [63:0] m_result_tdata,
    // logical conditions
    input logic        lq_known,
    input logic        lq_value,
    // counted events
    input logic        ev_result,
    input logic [ 1:0] ev_invalid,
    input logic [ 1:0] ev_summary_drop,
    // queue occupancy
    input logic [ 1:0] summary_push,
    input logic [31:0] summary_z_count,
    input logic [31:0] summary_x_count,
    input logic [31:0] raw_count,
    input logic [31:0] result_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_reset_outputs :
  assert property (disable iff (1'b0)
    !rst_n |-> !s_frame_z_tready && !s_frame_x_tready && !m_result_tvalid);

  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |=> !result_joined && !lq_known && !ev_result);

  // ==========================================================================
  // Frame streams
  // ==========================================================================

  a_ready_z :
  assert property (s_frame_z_tready == (summary_z_count < SEQ_SUMMARIES));

  a_ready_x :
  assert property (s_frame_x_tready == (summary_x_count < SEQ_SUMMARIES));

  // the decoders' side of the handshake
  a_frame_z_held :
  assert property (s_frame_z_tvalid && !s_frame_z_tready |=> s_frame_z_tvalid && $stable(
      {s_frame_z_tdata, s_frame_z_tlast}
  ));

  a_frame_x_held :
  assert property (s_frame_x_tvalid && !s_frame_x_tready |=> s_frame_x_tvalid && $stable(
      {s_frame_x_tdata, s_frame_x_tlast}
  ));

  // A status beat counts in the second cycle after its acceptance. A reset
  // in the cycle between clears the count, and the property reads that
  // cycle's rst_n because disable iff does not reach back to it.
  a_invalid_z :
  assert property (ev_invalid[0] == ($past(rst_n) && $past(
      s_frame_z_tvalid && s_frame_z_tready && s_frame_z_tlast && !s_frame_z_tdata[FST_VALID], 2
  )));

  a_invalid_x :
  assert property (ev_invalid[1] == ($past(rst_n) && $past(
      s_frame_x_tvalid && s_frame_x_tready && s_frame_x_tlast && !s_frame_x_tdata[FST_VALID], 2
  )));

  // ==========================================================================
  // Queues
  // ==========================================================================

  // A push into a full queue that no join empties is dropped and counted
  // in the next cycle, unless the push was in a reset cycle.
  a_summary_z_drop :
  assert property (ev_summary_drop[0] == $past(
      rst_n && summary_push[0] && summary_z_count == SEQ_SUMMARIES && !result_joined
  ));

  a_summary_x_drop :
  assert property (ev_summary_drop[1] == $past(
      rst_n && summary_push[1] && summary_x_count == SEQ_SUMMARIES && !result_joined
  ));

  a_summary_z_bound :
  assert property (summary_z_count <= SEQ_SUMMARIES);

  a_summary_x_bound :
  assert property (summary_x_count <= SEQ_SUMMARIES);

  a_raw_bound :
  assert property (raw_count <= SEQ_RESULTS);

  a_raw_room :
  assert property (raw_valid |-> raw_count < SEQ_RESULTS || result_joined);

  a_result_bound :
  assert property (result_count <= SEQ_RESULTS);

  a_result_valid_count :
  assert property (m_result_tvalid == (result_count != 0));

  // ==========================================================================
  // Join
  // ==========================================================================

  // An entry joins from the second cycle after its push. The pushes of the
  // previous cycle follow from the change of each count, kept by hand.
  logic        raw_valid_q;
  logic [31:0] summary_z_count_q;
  logic [31:0] summary_x_count_q;
  logic        result_joined_q;
  logic [31:0] z_pushed;
  logic [31:0] x_pushed;
  logic        ripe;

  // cleared in reset, as the counts are, so a reset of one cycle leaves
  // no push behind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_valid_q       <= 1'b0;
      summary_z_count_q <= '0;
      summary_x_count_q <= '0;
      result_joined_q   <= 1'b0;
    end else begin
      raw_valid_q       <= raw_valid;
      summary_z_count_q <= summary_z_count;
      summary_x_count_q <= summary_x_count;
      result_joined_q   <= result_joined;
    end
  end

  assign z_pushed = summary_z_count - summary_z_count_q + 32'(result_joined_q);
  assign x_pushed = summary_x_count - summary_x_count_q + 32'(result_joined_q);
  assign ripe = raw_count > 32'(raw_valid_q) && summary_z_count > z_pushed
      && summary_x_count > x_pushed;

  a_join_rule :
  assert property (result_joined == (ripe && result_count < SEQ_RESULTS));

  a_join_presents :
  assert property (result_joined |=> m_result_tvalid);

  // ==========================================================================
  // Result stream
  // ==========================================================================

  a_result_held :
  assert property (m_result_tvalid && !m_result_tready |=> m_result_tvalid && $stable(
      m_result_tdata
  ));

  a_result_known :
  assert property (m_result_tvalid |-> !$isunknown(m_result_tdata));

  a_result_zeros :
  assert property (m_result_tvalid |-> m_result_tdata[31:29] == '0 && m_result_tdata[63:48] == '0);

  a_result_valid_bit :
  assert property (m_result_tvalid |->
    m_result_tdata[RES_VALID] == !(|m_result_tdata[RES_INVALID_X:RES_ORDER_Z]));

  a_result_corrected :
  assert property (m_result_tvalid |-> m_result_tdata[RES_CORRECTED] == (m_result_tdata[RES_RAW]
      ^ (m_result_tdata[RES_BASIS] ? m_result_tdata[RES_FLIP_X] : m_result_tdata[RES_FLIP_Z])));

  a_result_aborted :
  assert property (m_result_tvalid && m_result_tdata[RES_ABORTED] |-> !m_result_tdata[RES_RAW]);

  a_ev_result :
  assert property (ev_result == $past(m_result_tvalid && m_result_tready));

  logic                 result_seen_q;
  logic [SEQ_EXP_W-1:0] result_exp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_seen_q <= 1'b0;
    end else if (m_result_tvalid && m_result_tready) begin
      result_seen_q <= 1'b1;
      result_exp_q  <= m_result_tdata[RES_EXP_LSB+:SEQ_EXP_W];
    end
  end

  a_result_in_order :
  assert property (m_result_tvalid |->
    m_result_tdata[RES_EXP_LSB+:SEQ_EXP_W] == (result_seen_q ? result_exp_q + 1'b1 : '0));

  // ==========================================================================
  // Results with their own summaries
  // ==========================================================================
  // Each stream's flip parity of an experiment is kept from its segments,
  // and the results leave in the order the experiments ended on each stream.
  // A full queue takes no status beat until the drop is reported, so a
  // dropped summary is the last one kept here.

  logic flips_z[$];
  logic flips_x[$];
  logic parity_z;
  logic parity_x;
  logic status_z;
  logic status_x;

  assign status_z = s_frame_z_tvalid && s_frame_z_tready && s_frame_z_tlast;
  assign status_x = s_frame_x_tvalid && s_frame_x_tready && s_frame_x_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flips_z.delete();
      flips_x.delete();
      parity_z <= 1'b0;
      parity_x <= 1'b0;
    end else begin
      if (m_result_tvalid && m_result_tready) begin
        if (flips_z.size() > 0) void'(flips_z.pop_front());
        if (flips_x.size() > 0) void'(flips_x.pop_front());
      end
      if (ev_summary_drop[0] && flips_z.size() > 0) void'(flips_z.pop_back());
      if (ev_summary_drop[1] && flips_x.size() > 0) void'(flips_x.pop_back());
      if (status_z) begin
        parity_z <= s_frame_z_tdata[FST_LAST] ? 1'b0 : parity_z ^ s_frame_z_tdata[FST_FLIP];
        if (s_frame_z_tdata[FST_LAST]) flips_z.push_back(parity_z ^ s_frame_z_tdata[FST_FLIP]);
      end
      if (status_x) begin
        parity_x <= s_frame_x_tdata[FST_LAST] ? 1'b0 : parity_x ^ s_frame_x_tdata[FST_FLIP];
        if (s_frame_x_tdata[FST_LAST]) flips_x.push_back(parity_x ^ s_frame_x_tdata[FST_FLIP]);
      end
    end
  end

  a_result_own_summary :
  assert property (m_result_tvalid |-> flips_z.size() > 0 && flips_x.size() > 0 &&
                   m_result_tdata[RES_FLIP_Z] == flips_z[0] &&
                   m_result_tdata[RES_FLIP_X] == flips_x[0])
  else $error("result joined with the summary of another experiment");

  // ==========================================================================
  // Logical query
  // ==========================================================================

  a_value_needs_known :
  assert property (lq_value |-> lq_known);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_summary_full :
  cover property (!s_frame_z_tready || !s_frame_x_tready);

  c_result_full :
  cover property (result_count == SEQ_RESULTS);

  c_join_back_to_back :
  cover property (result_joined && $past(result_joined));

  c_known :
  cover property (lq_known);

endmodule
