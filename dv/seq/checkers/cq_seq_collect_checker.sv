// ============================================================================
// cq_seq_collect_checker.sv : collector handshake and slot assertions
// ============================================================================

module cq_seq_collect_checker #(
    parameter int D             = 17,
    parameter int NUM_FEEDLINES = 80
) (
    input logic                                         clk,
    input logic                                         rst_n,
    // result beats
    input logic                                         s_meas_tvalid,
    input logic                                         s_meas_tready,
    input logic [                                 31:0] s_meas_tdata,
    // map window
    input logic                                         map_we,
    input logic                                         map_re,
    input logic [                                  6:0] map_addr,
    // allocation and abort
    input logic                                         alloc_valid,
    input logic [                                  7:0] alloc_tag,
    input logic [                                  3:0] slot_busy,
    input logic                                         abort,
    input logic                                         close_valid,
    // formation entries
    input logic                                         form_valid,
    input logic [                                  1:0] form_kind,
    input logic                                         form_discarded,
    input logic                                         form_incomplete,
    input logic [                              D*D-1:0] form_arrived,
    // counted events
    input logic [                                  3:0] ev_unexpected,
    input logic [                                  3:0] ev_duplicate,
    // slot state
    input logic [                                  3:0] slot_valid,
    input logic [                                  3:0] slot_armed,
    input logic [                                  3:0] slot_expired,
    input logic [                                  3:0] slot_discard,
    input logic [                                  3:0] slot_done,
    input logic [                                  3:0] trig_hit,
    input logic [                                 31:0] slot_tags,
    input logic                                         form_slot_entry,
    input logic [                                  1:0] form_slot,
    input logic                                         close_pending,
    // results written into a slot, two cycles after their beat
    input logic [                                  7:0] slot_write,
    input logic [                                  1:0] slot_write_slot,
    // latest-result writes
    input logic [                                  7:0] table_wr_valid,
    input logic [8 * $clog2(D * D + (D * D - 1)) - 1:0] table_wr_qid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Shadow of allocations and handovers
  // ==========================================================================

  logic                 handover;
  logic                 slot_handover;
  logic [SEQ_TAG_W-1:0] alloc_count;
  logic [SEQ_TAG_W-1:0] handed_count;
  logic                 alloc_seen;
  logic [SEQ_TAG_W-1:0] last_alloc_tag;
  logic [SEQ_TAG_W-1:0] close_count;

  assign handover      = form_valid;
  assign slot_handover = handover & form_slot_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_count    <= '0;
      handed_count   <= '0;
      alloc_seen     <= 1'b0;
      last_alloc_tag <= '0;
      close_count    <= '0;
    end else begin
      if (close_valid) close_count <= alloc_count + SEQ_TAG_W'(alloc_valid);
      if (alloc_valid) begin
        alloc_count    <= alloc_count + 1'b1;
        alloc_seen     <= 1'b1;
        last_alloc_tag <= alloc_tag;
      end
      if (slot_handover) handed_count <= handed_count + 1'b1;
    end
  end

  // ==========================================================================
  // Result beats and the map window
  // ==========================================================================

  a_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_meas_tready)
  else $error("s_meas_tready high in reset");

  a_ready_high :
  assert property (s_meas_tready)
  else $error("s_meas_tready low out of reset");

  a_map_write_range :
  assert property (map_we |-> 32'(map_addr) < NUM_FEEDLINES)
  else $error("map write past the last feedline");

  // the beats share the read port, which is only free with no slot held
  a_map_read_idle :
  assert property (map_re |-> slot_busy == '0)
  else $error("map read while a slot is held");

  // ==========================================================================
  // Slot allocation
  // ==========================================================================

  a_alloc_free :
  assert property (alloc_valid |-> !slot_busy[alloc_tag[SEQ_RSLOT_W-1:0]])
  else $error("allocation into a busy slot");

  a_alloc_order :
  assert property (alloc_valid && alloc_seen |-> alloc_tag == last_alloc_tag + 1'b1)
  else $error("round tags allocated out of order");

  a_busy_is_valid :
  assert property (slot_busy == slot_valid)
  else $error("slot_busy differs from the slot table");

  for (genvar slot = 0; slot < SEQ_ROUND_SLOTS; slot++) begin : g_slot
    a_slot_tag :
    assert property (slot_valid[slot] |-> slot_tags[slot*SEQ_TAG_W+:SEQ_RSLOT_W] == slot)
    else $error("slot holds a tag of another slot");

    // a held slot carries an allocated tag not yet handed over
    a_slot_window :
    assert property (slot_valid[slot] |->
                     SEQ_TAG_W'(slot_tags[slot*SEQ_TAG_W+:SEQ_TAG_W] - handed_count) <
                     SEQ_TAG_W'(alloc_count - handed_count))
    else $error("slot holds a tag outside the open window");

    // A reset of one cycle frees the held slots, and $fell sees the fall in
    // the cycle after it, which disable iff no longer masks.
    a_busy_fall :
    assert property (!$past(!rst_n) && $fell(slot_busy[slot]) |->
                     $past(slot_handover && form_slot == slot))
    else $error("slot freed without a handover");

    a_discard_untriggered :
    assert property (slot_discard[slot] |-> !trig_hit[slot])
    else $error("trigger report taken for a discarded slot");

    a_abort_discard :
    assert property (abort && slot_valid[slot] && !slot_armed[slot] && !trig_hit[slot] &&
                     !slot_done[slot] |=> slot_discard[slot])
    else $error("untriggered slot survived an abort");

    a_handover_closed :
    assert property (slot_handover && form_slot == slot |->
                     slot_done[slot] || slot_expired[slot] || slot_discard[slot])
    else $error("slot handed over before it closed");
  end

  // ==========================================================================
  // Formation entries
  // ==========================================================================

  a_form_kind :
  assert property (form_valid |-> form_kind != 2'd3)
  else $error("undefined formation kind");

  a_handover_order :
  assert property (slot_handover |->
                   handed_count != alloc_count && form_slot == handed_count[SEQ_RSLOT_W-1:0])
  else $error("slot handed over out of tag order");

  a_close_last :
  assert property (handover && form_kind == FORM_CLOSE |->
                   handed_count == close_count && form_arrived == '0)
  else $error("closing entry before an allocated slot");

  a_close_pending :
  assert property (close_valid |-> !close_pending)
  else $error("second closing entry before the first was formed");

  a_incomplete_kind :
  assert property (form_valid && form_incomplete |-> !form_discarded && form_kind != FORM_CLOSE)
  else $error("incomplete flag on a discarded or closing entry");

  a_syndrome_complete :
  assert property (form_valid && form_kind == FORM_SYNDROME && !form_discarded &&
                   !form_incomplete |-> &form_arrived[SEQ_ANCILLAS-1:0])
  else $error("complete syndrome entry with results missing");

  a_final_complete :
  assert property (form_valid && form_kind == FORM_FINAL && !form_discarded && !form_incomplete |->
                   &form_arrived)
  else $error("complete final entry with results missing");

  a_syndrome_no_data :
  assert property (form_valid && form_kind == FORM_SYNDROME |-> !form_arrived[SEQ_DATA-1])
  else $error("syndrome entry holds bit 288");

  // ==========================================================================
  // Results into slots
  // ==========================================================================
  // A beat accepted in t writes its results into a slot at the end of t + 2,
  // and only into the slot holding the beat's own tag.

  logic [SEQ_TAG_W-1:0] beat_tag_q1;
  logic [SEQ_TAG_W-1:0] beat_tag_q2;

  always_ff @(posedge clk) begin
    beat_tag_q1 <= s_meas_tdata[MEAS_TAG_LSB+:SEQ_TAG_W];
    beat_tag_q2 <= beat_tag_q1;
  end

  a_result_own_tag :
  assert property (slot_write != '0 |-> slot_valid[slot_write_slot] &&
                   slot_tags[slot_write_slot*SEQ_TAG_W+:SEQ_TAG_W] == beat_tag_q2)
  else $error("result written into the slot of another tag");

  // ==========================================================================
  // Counts and latest-result writes
  // ==========================================================================

  a_event_count :
  assert property (int'(ev_unexpected) + int'(ev_duplicate) <= SEQ_FEED_SLOTS)
  else $error("more dropped results than slots in a beat");

  for (genvar lane = 0; lane < SEQ_FEED_SLOTS; lane++) begin : g_lane
    a_write_qid :
    assert property (table_wr_valid[lane] |->
                     int'(table_wr_qid[lane*SEQ_QID_W+:SEQ_QID_W]) < SEQ_QUBITS)
    else $error("latest-result write past the last qubit");

    for (genvar other = lane + 1; other < SEQ_FEED_SLOTS; other++) begin : g_other
      a_write_distinct :
      assert property (table_wr_valid[lane] && table_wr_valid[other] |->
                       table_wr_qid[lane*SEQ_QID_W+:SEQ_QID_W] !=
                       table_wr_qid[other*SEQ_QID_W+:SEQ_QID_W])
      else $error("two lanes write one qubit in a cycle");
    end
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_back_to_back :
  cover property (s_meas_tvalid ##1 s_meas_tvalid ##1 s_meas_tvalid);

  c_handover_run :
  cover property (slot_handover ##1 slot_handover);

  c_discarded :
  cover property (handover && form_discarded);

  c_incomplete :
  cover property (handover && form_incomplete);

  c_close :
  cover property (handover && form_kind == FORM_CLOSE);

  c_all_busy :
  cover property (slot_busy == '1);

endmodule
