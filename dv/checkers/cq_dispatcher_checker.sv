// ============================================================================
// cq_dispatcher_checker.sv : dispatcher handshake and slot assertions
// ============================================================================
module cq_dispatcher_checker #(
    parameter integer D           = 17,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               seg_open_valid,
    input logic [                       15:0] seg_open_seq,
    input logic                               seg_open_first,
    input logic [                       15:0] seg_open_index,
    input logic                               seg_close_valid,
    input logic [                       15:0] seg_close_seq,
    input logic                               seg_close_last,
    input logic [             RING_SLOTS-1:0] slot_free,
    input logic                               store_rd_valid,
    input logic                               store_rd_data_valid,
    input logic [            NUM_ENGINES-1:0] desc_valid,
    input logic [            NUM_ENGINES-1:0] desc_ready,
    input logic                               desc_type,
    input logic [                       15:0] desc_seq,
    input logic [                       15:0] desc_index,
    input logic [      $clog2(3 * D + 1)-1:0] desc_rounds,
    input logic                               desc_open_below,
    input logic                               desc_open_above,
    input logic [      $clog2(3 * D + 1)-1:0] desc_core_first,
    input logic [      $clog2(3 * D + 1)-1:0] desc_core_last,
    input logic [                        2:0] desc_ws,
    input logic [                        2:0] desc_wt,
    input logic                               desc_last,
    input logic [                        4:0] desc_reason,
    input logic [            NUM_ENGINES-1:0] def_valid,
    input logic [            NUM_ENGINES-1:0] def_ready,
    input logic [      $clog2(3 * D + 1)-1:0] def_round,
    input logic [$clog2((D * D - 1) / 2)-1:0] def_stab,
    input logic                               def_end,
    input logic [            NUM_ENGINES-1:0] art_valid,
    input logic [            NUM_ENGINES-1:0] art_ready,
    input logic                               commit_valid,
    input logic [                       15:0] commit_seq,
    input logic [                        3:0] windows_waiting,
    input logic [       $clog2(RING_SLOTS):0] ring_occupancy,
    input logic [             RING_SLOTS-1:0] ready_reg,
    input logic                               pick,
    input logic [     $clog2(RING_SLOTS)-1:0] pick_slot,
    input logic                               first_we,
    input logic                               last_we,
    input logic [     $clog2(RING_SLOTS)-1:0] above_slot,
    input logic [     $clog2(RING_SLOTS)-1:0] below_slot,
    input logic [                       15:0] art_sel_seq,
    input logic [                        2:0] fifo_count
);

  // verilator lint_off UNUSEDPARAM
  `include "cq_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer FIFO_DEPTH = 4;
  localparam integer DESC_FIELDS_W = 4 + SEQ_W + SEGIDX_W + 3 * WROUND_W + 2 * WEIGHT_W + REASON_W;

  // --------------------------------------------------------------------------
  // Shadow slot table
  // --------------------------------------------------------------------------
  logic [RING_SLOTS-1:0] shadow_seam;
  logic [RING_SLOTS-1:0] shadow_last;
  logic [RING_SLOTS-1:0] shadow_committed;
  logic [     SEQ_W-1:0] shadow_seq                             [RING_SLOTS];
  logic [          31:0] shadow_experiment                      [RING_SLOTS];
  logic [          31:0] experiment_count;
  logic [     SEQ_W-1:0] commit_next;

  wire  [    SLOT_W-1:0] open_slot = seg_open_seq[SLOT_W-1:0];
  wire  [    SLOT_W-1:0] close_slot = seg_close_seq[SLOT_W-1:0];
  wire  [    SLOT_W-1:0] commit_slot = commit_seq[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_seam      <= '0;
      shadow_last      <= '0;
      shadow_committed <= '0;
      experiment_count <= '0;
      commit_next      <= '0;
      for (int slot = 0; slot < RING_SLOTS; slot++) begin
        shadow_seq[slot]        <= '0;
        shadow_experiment[slot] <= '0;
      end
    end else begin
      if (seg_open_valid) begin
        shadow_seam[open_slot]       <= seg_open_index[0];
        shadow_last[open_slot]       <= 1'b0;
        shadow_committed[open_slot]  <= 1'b0;
        shadow_seq[open_slot]        <= seg_open_seq;
        shadow_experiment[open_slot] <= experiment_count + (seg_open_first ? 1 : 0);
        if (seg_open_first) experiment_count <= experiment_count + 1;
      end
      if (seg_close_valid) shadow_last[close_slot] <= seg_close_last;
      if (commit_valid) begin
        shadow_committed[commit_slot] <= 1'b1;
        commit_next                   <= commit_seq + 1'b1;
      end
    end
  end

  // $past and $rose look back one cycle, which must not reach into reset
  logic past_ok;

  always_ff @(posedge clk) begin
    past_ok <= rst_n;
  end

  // --------------------------------------------------------------------------
  // Load tracking
  // --------------------------------------------------------------------------
  logic                   loading;
  logic [NUM_ENGINES-1:0] load_engine;
  logic                   load_skip;
  logic                   load_started;
  logic [   WROUND_W-1:0] load_rounds;
  logic [     NODE_W-1:0] load_last_node;

  wire                    desc_take = |(desc_valid & desc_ready);
  wire                    def_take = |(def_valid & def_ready);
  wire  [     NODE_W-1:0] def_node = {def_round, def_stab};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading        <= 1'b0;
      load_engine    <= '0;
      load_skip      <= 1'b0;
      load_started   <= 1'b0;
      load_rounds    <= '0;
      load_last_node <= '0;
    end else begin
      if (desc_take) begin
        loading      <= 1'b1;
        load_engine  <= desc_valid & desc_ready;
        load_skip    <= |desc_reason;
        load_started <= 1'b0;
        load_rounds  <= desc_rounds;
      end
      if (def_take) begin
        load_started   <= 1'b1;
        load_last_node <= def_node;
        if (def_end) loading <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor and defect handshakes
  // --------------------------------------------------------------------------
  wire [DESC_FIELDS_W-1:0] desc_fields = {
    desc_type,
    desc_seq,
    desc_index,
    desc_rounds,
    desc_open_below,
    desc_open_above,
    desc_core_first,
    desc_core_last,
    desc_ws,
    desc_wt,
    desc_last,
    desc_reason
  };

  desc_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(desc_valid));

  def_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(def_valid));

  art_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(art_ready));

  one_load_desc :
  assert property (@(posedge clk) disable iff (!rst_n) loading |-> desc_valid == '0);

  one_load_def :
  assert property (@(posedge clk) disable iff (!rst_n)
                   def_valid != '0 |-> loading && (def_valid == load_engine));

  skip_end_only :
  assert property (@(posedge clk) disable iff (!rst_n) def_valid != '0 && load_skip |-> def_end);

  def_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   def_valid != '0 && !def_end && load_started |-> def_node > load_last_node);

  def_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   def_valid != '0 && !def_end |-> def_round < load_rounds);

  desc_core_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_valid != '0 |->
                   desc_core_first <= desc_core_last && desc_core_last < desc_rounds);

  generate
    for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine
      desc_held :
      assert property (@(posedge clk) disable iff (!rst_n)
                       desc_valid[engine] && !desc_ready[engine] |=>
                       desc_valid[engine] && $stable(
          desc_fields
      ));

      desc_to_idle :
      assert property (@(posedge clk) disable iff (!rst_n || !past_ok) $rose(
          desc_valid[engine]
      ) |-> $past(
          desc_ready[engine]
      ));

      def_held :
      assert property (@(posedge clk) disable iff (!rst_n)
                       def_valid[engine] && !def_ready[engine] |=>
                       def_valid[engine] && $stable(
          {def_round, def_stab, def_end}
      ));

      art_ready_only_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
                       art_ready[engine] && art_valid[engine] |=> !art_ready[engine]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Store port and loader FIFO
  // --------------------------------------------------------------------------
  store_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !past_ok) store_rd_data_valid == $past(
      store_rd_valid
  ));

  fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) <= FIFO_DEPTH);

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  admit_free :
  assert property (@(posedge clk) disable iff (!rst_n) seg_open_valid |-> slot_free[open_slot]);

  first_is_index_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seg_open_valid |-> seg_open_first == (seg_open_index == '0));

  close_open_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seg_close_valid |->
                   (seg_open_valid && seg_open_seq == seg_close_seq) ||
                   (!slot_free[close_slot] && shadow_seq[close_slot] == seg_close_seq));

  commit_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_valid |-> !slot_free[commit_slot] && shadow_seq[commit_slot] == commit_seq);

  occupancy_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !past_ok) ring_occupancy == $past(
      $countones(~slot_free)
  ));

  waiting_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(windows_waiting) <= RING_SLOTS && 32'(windows_waiting) <= 32'(ring_occupancy));

  generate
    for (genvar slot = 0; slot < RING_SLOTS; slot++) begin : gen_slot
      localparam integer NEXT = (slot + 1) % RING_SLOTS;

      release_after_commit :
      assert property (@(posedge clk) disable iff (!rst_n || !past_ok) $rose(
          slot_free[slot]
      ) |-> shadow_committed[slot] &&
          (!shadow_seam[slot] || shadow_last[slot] ||
           (shadow_committed[NEXT] && shadow_seq[NEXT] == shadow_seq[slot] + 1'b1)));

      ready_allocated :
      assert property (@(posedge clk) disable iff (!rst_n || !past_ok) ready_reg[slot] |-> $past(
          !slot_free[slot]
      ));

      // Oldest first: no ready window is closer to the next commit than the pick.
      pick_oldest :
      assert property (@(posedge clk) disable iff (!rst_n)
                       pick && ready_reg[slot] |->
                       SEQ_W'(shadow_seq[slot] - commit_next) >=
                       SEQ_W'(shadow_seq[pick_slot] - commit_next));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Artificial vector targets
  // --------------------------------------------------------------------------
  wire [SLOT_W-1:0] source_slot = art_sel_seq[SLOT_W-1:0];
  wire source_present = !slot_free[source_slot] && shadow_seq[source_slot] == art_sel_seq;

  first_target :
  assert property (@(posedge clk) disable iff (!rst_n)
                   first_we |->
                   !slot_free[above_slot] && shadow_seam[above_slot] &&
                   shadow_seq[above_slot] == SEQ_W'(art_sel_seq + 1'b1) &&
                   (!source_present ||
                    shadow_experiment[above_slot] == shadow_experiment[source_slot]));

  last_target :
  assert property (@(posedge clk) disable iff (!rst_n)
                   last_we |->
                   !slot_free[below_slot] && shadow_seam[below_slot] &&
                   shadow_seq[below_slot] == SEQ_W'(art_sel_seq - 1'b1) &&
                   (!source_present ||
                    shadow_experiment[below_slot] == shadow_experiment[source_slot]));

endmodule
