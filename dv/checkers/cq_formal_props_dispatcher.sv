// ============================================================================
// cq_formal_props_dispatcher.sv : slot rules of the formal proof
// ============================================================================

module cq_formal_props_dispatcher #(
    parameter integer D           = 17,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    seg_open_valid,
    seg_open_seq,
    seg_open_first,
    seg_open_index,
    seg_close_valid,
    seg_close_seq,
    seg_close_last,
    slot_free,
    desc_valid,
    desc_ready,
    desc_type,
    desc_seq,
    def_valid,
    def_ready,
    def_end,
    art_valid,
    art_ready,
    art_seq,
    commit_valid,
    commit_seq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_BITS = (SLOT_W > 0) ? SLOT_W : 1;

  // verilog_format: off
  input logic                         clk;
  input logic                         rst_n;
  input logic                         seg_open_valid;
  input logic             [SEQ_W-1:0] seg_open_seq;
  input logic                         seg_open_first;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic          [SEGIDX_W-1:0] seg_open_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                         seg_close_valid;
  input logic             [SEQ_W-1:0] seg_close_seq;
  input logic                         seg_close_last;
  input logic        [RING_SLOTS-1:0] slot_free;
  input logic       [NUM_ENGINES-1:0] desc_valid;
  input logic       [NUM_ENGINES-1:0] desc_ready;
  input logic                         desc_type;
  input logic             [SEQ_W-1:0] desc_seq;
  input logic       [NUM_ENGINES-1:0] def_valid;
  input logic       [NUM_ENGINES-1:0] def_ready;
  input logic                         def_end;
  input logic       [NUM_ENGINES-1:0] art_valid;
  input logic       [NUM_ENGINES-1:0] art_ready;
  input logic [NUM_ENGINES*SEQ_W-1:0] art_seq;
  input logic                         commit_valid;
  input logic             [SEQ_W-1:0] commit_seq;
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_BITS-1:0] slot_of(input logic [SEQ_W-1:0] seq);
    return (SLOT_W > 0) ? seq[SLOT_BITS-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Slot table as the specification describes it
  // ==========================================================================

  logic [ RING_SLOTS-1:0] spec_alloc;
  logic [ RING_SLOTS-1:0] spec_seam;
  logic [ RING_SLOTS-1:0] spec_first;
  logic [ RING_SLOTS-1:0] spec_last;
  logic [ RING_SLOTS-1:0] spec_closed;
  logic [ RING_SLOTS-1:0] spec_dispatched;
  logic [ RING_SLOTS-1:0] spec_lower_done;
  logic [ RING_SLOTS-1:0] spec_upper_done;
  logic [      SEQ_W-1:0] spec_seq        [RING_SLOTS];
  logic [      SEQ_W-1:0] expect_commit;
  logic                   loading;
  logic [NUM_ENGINES-1:0] load_engine;

  logic [NUM_ENGINES-1:0] desc_taken;
  logic [NUM_ENGINES-1:0] def_taken;
  logic [NUM_ENGINES-1:0] art_taken;
  logic [  SLOT_BITS-1:0] commit_slot;
  logic [  SLOT_BITS-1:0] commit_prev;
  logic [  SLOT_BITS-1:0] desc_slot;
  logic [  SLOT_BITS-1:0] next_slot;

  assign desc_taken  = desc_valid & desc_ready;
  assign def_taken   = def_valid & def_ready;
  assign art_taken   = art_valid & art_ready;
  assign commit_slot = slot_of(commit_seq);
  assign commit_prev = slot_of(commit_seq - 1'b1);
  assign desc_slot   = slot_of(desc_seq);
  assign next_slot   = slot_of(desc_seq + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spec_alloc      <= '0;
      spec_closed     <= '0;
      spec_dispatched <= '0;
      expect_commit   <= '0;
      loading         <= 1'b0;
      load_engine     <= '0;
    end else begin
      if (seg_close_valid) begin
        spec_closed[slot_of(seg_close_seq)] <= 1'b1;
        spec_last[slot_of(seg_close_seq)]   <= seg_close_last;
      end
      if (seg_open_valid) begin
        spec_alloc[slot_of(seg_open_seq)]      <= 1'b1;
        spec_seam[slot_of(seg_open_seq)]       <= seg_open_index[0];
        spec_first[slot_of(seg_open_seq)]      <= seg_open_first;
        spec_last[slot_of(seg_open_seq)]       <= 1'b0;
        spec_closed[slot_of(seg_open_seq)]     <= 1'b0;
        spec_dispatched[slot_of(seg_open_seq)] <= 1'b0;
        spec_lower_done[slot_of(seg_open_seq)] <= 1'b0;
        spec_upper_done[slot_of(seg_open_seq)] <= 1'b0;
        spec_seq[slot_of(seg_open_seq)]        <= seg_open_seq;
      end
      if (|desc_taken) begin
        spec_dispatched[desc_slot] <= 1'b1;
        loading                    <= 1'b1;
        load_engine                <= desc_taken;
      end
      if (|(def_taken & load_engine) && def_end) loading <= 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (art_taken[engine]) begin
          if (!spec_last[slot_of(art_seq[engine*SEQ_W+:SEQ_W])])
            spec_lower_done[slot_of(art_seq[engine*SEQ_W+:SEQ_W]+1'b1)] <= 1'b1;
          if (!spec_first[slot_of(art_seq[engine*SEQ_W+:SEQ_W])])
            spec_upper_done[slot_of(art_seq[engine*SEQ_W+:SEQ_W]-1'b1)] <= 1'b1;
        end
      end
      if (commit_valid) begin
        expect_commit <= expect_commit + 1'b1;
        if (!spec_seam[commit_slot]) begin
          spec_alloc[commit_slot] <= 1'b0;
          if (!spec_first[commit_slot]) spec_alloc[commit_prev] <= 1'b0;
        end else if (spec_last[commit_slot]) begin
          spec_alloc[commit_slot] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Admission and release
  // ==========================================================================

  a_open_free :
  assert property (disable iff (!rst_n) seg_open_valid |-> slot_free[slot_of(seg_open_seq)]);

  a_free_matches_rules :
  assert property (disable iff (!rst_n) ##1 slot_free == ~spec_alloc);

  a_commit_admitted :
  assert property (disable iff (!rst_n)
    commit_valid |-> commit_seq == expect_commit && spec_alloc[commit_slot] &&
      spec_seq[commit_slot] == commit_seq && spec_dispatched[commit_slot]);

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  a_desc_one :
  assert property (disable iff (!rst_n) $onehot0(desc_valid));

  a_desc_idle_engine :
  assert property (disable iff (!rst_n) (desc_valid & ~desc_ready) == '0);

  a_desc_between_loads :
  assert property (disable iff (!rst_n) |desc_taken |-> !loading);

  a_desc_waiting_window :
  assert property (disable iff (!rst_n)
    |desc_taken |-> spec_alloc[desc_slot] && spec_seq[desc_slot] == desc_seq &&
      spec_closed[desc_slot] && !spec_dispatched[desc_slot] &&
      desc_type == (spec_seam[desc_slot] ? WIN_B : WIN_A));

  a_core_ready :
  assert property (disable iff (!rst_n)
    |desc_taken && desc_type == WIN_A |-> spec_last[desc_slot] ||
      (spec_alloc[next_slot] && spec_seq[next_slot] == desc_seq + 1'b1 && spec_closed[next_slot]));

  a_seam_ready :
  assert property (disable iff (!rst_n)
    |desc_taken && desc_type == WIN_B |->
      spec_lower_done[desc_slot] && (spec_upper_done[desc_slot] || spec_last[desc_slot]));

  // ==========================================================================
  // Loads
  // ==========================================================================

  a_def_one :
  assert property (disable iff (!rst_n) $onehot0(def_valid));

  a_def_to_loader :
  assert property (disable iff (!rst_n) |def_valid |-> loading && def_valid == load_engine);

endmodule

bind cq_dispatcher cq_formal_props_dispatcher #(
    .D          (D),
    .NUM_ENGINES(NUM_ENGINES),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_formal_props_dispatcher (
    .clk            (clk),
    .rst_n          (rst_n),
    .seg_open_valid (seg_open_valid),
    .seg_open_seq   (seg_open_seq),
    .seg_open_first (seg_open_first),
    .seg_open_index (seg_open_index),
    .seg_close_valid(seg_close_valid),
    .seg_close_seq  (seg_close_seq),
    .seg_close_last (seg_close_last),
    .slot_free      (slot_free),
    .desc_valid     (desc_valid),
    .desc_ready     (desc_ready),
    .desc_type      (desc_type),
    .desc_seq       (desc_seq),
    .def_valid      (def_valid),
    .def_ready      (def_ready),
    .def_end        (def_end),
    .art_valid      (art_valid),
    .art_ready      (art_ready),
    .art_seq        (art_seq),
    .commit_valid   (commit_valid),
    .commit_seq     (commit_seq)
);
