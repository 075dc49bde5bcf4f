// ============================================================================
// cq_seq_timed_queue_checker.sv : timed queue release and occupancy rules
// ============================================================================

module cq_seq_timed_queue_checker #(
    parameter int          D          = 17,
    parameter logic [47:0] TIME_RESET = 48'd0
) (
    clk,
    rst_n,
    now,
    push_valid,
    push_time,
    push_body,
    push_cond,
    flush,
    count,
    m_cmd_tvalid,
    m_cmd_tready,
    m_cmd_tdata,
    trig_valid,
    trig_tag,
    trig_late,
    ev_cmd,
    ev_late,
    ev_feedback_late,
    ev_cond_false,
    slot_valid,
    fetch,
    ram_count,
    out_valid,
    dropped
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int QUEUE_DEPTH = 64;
  localparam int SLOTS = 4;

  input logic clk;
  input logic rst_n;
  input logic [SEQ_TIME_W-1:0] now;
  input logic push_valid;
  input logic [SEQ_TIME_W-1:0] push_time;
  input logic [CMD_BODY_W-1:0] push_body;
  input logic [COND_W-1:0] push_cond;
  input logic flush;
  input logic [6:0] count;
  input logic m_cmd_tvalid;
  input logic m_cmd_tready;
  input logic [CMD_W-1:0] m_cmd_tdata;
  input logic trig_valid;
  input logic [SEQ_TAG_W-1:0] trig_tag;
  input logic trig_late;
  input logic ev_cmd;
  input logic ev_late;
  input logic ev_feedback_late;
  input logic ev_cond_false;
  input logic [SLOTS-1:0] slot_valid;
  input logic fetch;
  input logic [6:0] ram_count;
  input logic out_valid;
  input logic dropped;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Shadow of the queue
  // ==========================================================================
  // Pending entries are neither presented nor dropped. The shown command
  // was presented in an earlier cycle and is not yet accepted, and only its
  // timestamp is kept.

  typedef struct packed {
    logic [SEQ_TIME_W-1:0] stamp;
    logic [CMD_BODY_W-1:0] body;
    logic                  conditional;
    logic [SEQ_TIME_W-1:0] pushed;
  } entry_t;

  entry_t                  pending       [$];
  logic   [SEQ_TIME_W-1:0] shown_stamp;
  logic                    shown_waiting;
  logic                    done_seen;
  logic   [SEQ_TIME_W-1:0] done_cycle;

  logic                    accept;
  logic                    drop;
  logic                    released;
  logic   [SEQ_TIME_W-1:0] release_cycle;
  logic   [SEQ_TIME_W-1:0] after_push;
  logic   [SEQ_TIME_W-1:0] after_done;
  entry_t                  head;
  logic                    late;
  logic                    release_ahead;

  assign accept   = m_cmd_tvalid & m_cmd_tready;
  assign drop     = ev_feedback_late | ev_cond_false;
  assign released = m_cmd_tvalid & ~shown_waiting;

  // Times wrap, and a is before b when a - b has its top bit set.
  function automatic logic time_before(logic [SEQ_TIME_W-1:0] a, logic [SEQ_TIME_W-1:0] b);
    logic [SEQ_TIME_W-1:0] difference;
    difference = a - b;
    return difference[SEQ_TIME_W-1];
  endfunction

  // release cycle of the head, the latest of timestamp, push + 2 and
  // previous done + 1
  always_comb begin
    head = (pending.size() > 0) ? pending[0] : '0;
    late = released ? (now != head.stamp) : (now != shown_stamp);
    after_push = head.pushed + 2'd2;
    after_done = done_cycle + 1'b1;
    release_cycle = head.stamp;
    if (time_before(release_cycle, after_push)) release_cycle = after_push;
    if (done_seen && time_before(release_cycle, after_done)) release_cycle = after_done;
    release_ahead = time_before(now, release_cycle);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      shown_stamp   <= '0;
      shown_waiting <= 1'b0;
      done_seen     <= 1'b0;
      done_cycle    <= '0;
    end else begin
      if (released) begin
        shown_stamp   <= head.stamp;
        shown_waiting <= ~m_cmd_tready;
        void'(pending.pop_front());
      end else if (accept) begin
        shown_waiting <= 1'b0;
      end
      if (drop) void'(pending.pop_front());
      if (accept || drop) begin
        done_seen  <= 1'b1;
        done_cycle <= now;
      end
      if (flush) begin
        pending.delete();
      end else if (push_valid) begin
        pending.push_back('{stamp: push_time, body: push_body, conditional: push_cond[COND_W-1],
                          pushed: now});
      end
    end
  end

  // ==========================================================================
  // Time base
  // ==========================================================================

  a_now_starts :
  assert property (disable iff (1'b0) !rst_n ##1 rst_n |-> now == TIME_RESET)
  else $error("now is not TIME_RESET in the first cycle after reset");

  a_now_counts :
  assert property (rst_n |=> now == $past(now) + 1'b1)
  else $error("now did not advance by one");

  // ==========================================================================
  // Command handshake
  // ==========================================================================

  a_tvalid_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !m_cmd_tvalid)
  else $error("m_cmd_tvalid high in reset");

  a_cmd_known :
  assert property (!$isunknown(m_cmd_tvalid) && (!m_cmd_tvalid || !$isunknown(m_cmd_tdata)))
  else $error("m_cmd is unknown");

  a_cmd_held :
  assert property (m_cmd_tvalid && !m_cmd_tready |=> m_cmd_tvalid && $stable(m_cmd_tdata))
  else $error("m_cmd dropped or changed before tready");

  // ==========================================================================
  // Release order and cycle
  // ==========================================================================

  a_release_has_entry :
  assert property (released || drop |-> pending.size() > 0)
  else $error("command released from an empty queue");

  a_release_in_order :
  assert property (released |-> m_cmd_tdata == {head.body, head.stamp[CMD_STAMP_W-1:0]})
  else $error("command released out of push order");

  a_release_cycle :
  assert property (released || drop |-> now == release_cycle)
  else
    $error(
        "command released or dropped in %0d, expected %0d", $sampled(now), $sampled(release_cycle)
    );

  a_release_not_early :
  assert property (released || drop |-> !time_before(now, head.stamp))
  else $error("command released or dropped before its timestamp");

  a_no_early_wait :
  assert property (!released && !drop && !shown_waiting && !flush && pending.size() > 0 |->
                   release_ahead)
  else $error("head held past its release cycle %0d", $sampled(release_cycle));

  a_drop_conditional :
  assert property (drop |-> head.conditional)
  else $error("unconditional command dropped");

  a_drop_one_cause :
  assert property (!(ev_feedback_late && ev_cond_false))
  else $error("drop counted as both unknown and false");

  a_drop_shows_nothing :
  assert property (drop |-> !released)
  else $error("command presented in a drop cycle");

  // ==========================================================================
  // Flush
  // ==========================================================================

  a_flush_keeps_shown :
  assert property (flush |-> m_cmd_tvalid == shown_waiting)
  else $error("flush kept a command not presented in the abort cycle");

  a_flush_drops_nothing :
  assert property (flush |-> !drop)
  else $error("drop counted in the flush cycle");

  a_flush_leaves_shown :
  assert property (flush |=> int'(count) == int'(shown_waiting))
  else $error("queue holds more than the presented command after flush");

  a_flush_empties :
  assert property (flush |=> count <= 7'd1)
  else $error("queue not empty after flush");

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  a_count_shadow :
  assert property (int'(count) == pending.size() + int'(shown_waiting))
  else
    $error(
        "count %0d, shadow holds %0d",
        $sampled(
            count
        ),
        $sampled(
            pending.size() + int'(shown_waiting)
        )
    );

  a_count_range :
  assert property (int'(count) <= QUEUE_DEPTH)
  else $error("count above the queue depth");

  a_push_not_full :
  assert property (push_valid |-> int'(count) < QUEUE_DEPTH)
  else $error("push into a full queue");

  a_storage_sum :
  assert property (int'(count) == int'(ram_count) + $countones(
      slot_valid
  ) + int'(fetch) + int'(out_valid) + int'(dropped))
  else $error("count does not match the stored entries");

  a_slots_thermometer :
  assert property ((slot_valid & (slot_valid + 1'b1)) == '0)
  else $error("slot valid bits are not a thermometer");

  // the condition read of the next head needs it in a slot two cycles early
  a_fetch_behind_two :
  assert property (fetch |-> slot_valid[1])
  else $error("RAM word arriving with fewer than two slots filled");

  a_ram_behind_slots :
  assert property (ram_count != '0 |-> slot_valid[2] || (slot_valid[1] && fetch))
  else $error("RAM holds entries while the slots run low");

  // ==========================================================================
  // Events and trigger reports
  // ==========================================================================

  logic                 accept_q;
  logic                 late_q;
  logic                 trigger_q;
  logic [SEQ_TAG_W-1:0] tag_q;

  always_ff @(posedge clk) begin
    accept_q <= accept;
    late_q <= late;
    trigger_q <= (m_cmd_tdata[CMD_KIND_LSB+:2] == CMD_SYNDROME) ||
        (m_cmd_tdata[CMD_KIND_LSB+:2] == CMD_FINAL);
    tag_q <= m_cmd_tdata[CMD_TAG_LSB+:SEQ_TAG_W];
  end

  a_ev_cmd :
  assert property (rst_n ##1 1'b1 |-> ev_cmd == accept_q)
  else $error("ev_cmd does not follow the accept");

  a_ev_late :
  assert property (rst_n ##1 1'b1 |-> ev_late == (accept_q && late_q))
  else $error("ev_late does not match the accepted command's cycle");

  a_trig_report :
  assert property (rst_n ##1 1'b1 |-> trig_valid == (accept_q && trigger_q))
  else $error("trigger report does not follow a trigger accept");

  a_trig_fields :
  assert property (trig_valid |-> trig_tag == tag_q && trig_late == late_q)
  else $error("trigger report tag or late flag wrong");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_back_to_back :
  cover property (accept ##1 accept);

  c_late_accept :
  cover property (accept && late);

  c_drop_unknown :
  cover property (ev_feedback_late);

  c_drop_false :
  cover property (ev_cond_false);

  c_flush_keeps :
  cover property (flush && m_cmd_tvalid);

  c_full :
  cover property (int'(count) == QUEUE_DEPTH);

  c_ram_used :
  cover property (fetch);

endmodule
