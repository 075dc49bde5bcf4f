// ============================================================================
// cq_formal_dispatcher.sv : dispatcher slot rules proof harness
// ============================================================================

module cq_formal_dispatcher #(
    parameter integer D           = 3,
    parameter integer NUM_ENGINES = 2,
    parameter integer MAX_DEFECTS = 8,
    parameter integer RING_SLOTS  = 4
) (
    clk,
    rst_n,
    seg_open_valid,
    seg_open_ws,
    seg_open_wt,
    seg_close_valid,
    seg_close_rounds,
    seg_close_last,
    seg_close_protocol,
    store_rd_round,
    store_rd_stab,
    bank_count,
    bank_overflow,
    desc_ready,
    def_ready,
    art_valid,
    art_invalid,
    art_below,
    art_above,
    finish,
    commit_valid
);

  `include "cq_defs.vh"

  // verilog_format: off
  input                                clk;
  input                                rst_n;
  input                                seg_open_valid;
  input               [WEIGHT_W-1:0]   seg_open_ws;
  input               [WEIGHT_W-1:0]   seg_open_wt;
  input                                seg_close_valid;
  input               [SROUND_W-1:0]   seg_close_rounds;
  input                                seg_close_last;
  input                                seg_close_protocol;
  input               [SROUND_W-1:0]   store_rd_round;
  input               [STAB_W-1:0]     store_rd_stab;
  input    [RING_SLOTS*DCOUNT_W-1:0]   bank_count;
  input             [RING_SLOTS-1:0]   bank_overflow;
  input            [NUM_ENGINES-1:0]   desc_ready;
  input            [NUM_ENGINES-1:0]   def_ready;
  input            [NUM_ENGINES-1:0]   art_valid;
  input            [NUM_ENGINES-1:0]   art_invalid;
  input  [NUM_ENGINES*NUM_STABS-1:0]   art_below;
  input  [NUM_ENGINES*NUM_STABS-1:0]   art_above;
  input            [NUM_ENGINES-1:0]   finish;
  input                                commit_valid;
  // verilog_format: on

  // ==========================================================================
  // Neighbour state kept by the harness
  // ==========================================================================

  // ingest
  reg [SEQ_W-1:0] open_seq;
  reg seg_active;
  reg [SEGIDX_W-1:0] active_index;
  reg next_first_q;
  reg [SEGIDX_W-1:0] next_index_q;
  wire [SEQ_W-1:0] active_seq = open_seq - 1'b1;
  wire seg_open_first = seg_close_valid ? seg_close_last : next_first_q;
  wire [         SEGIDX_W-1:0] seg_open_index = seg_close_valid ?
      (seg_close_last ? {SEGIDX_W{1'b0}} : active_index + 1'b1) : next_index_q;

  // defect store read port
  reg read_q;

  // engines
  reg [NUM_ENGINES-1:0] engine_busy;
  reg [NUM_ENGINES-1:0] engine_core;
  reg [NUM_ENGINES-1:0] engine_loaded;
  reg [NUM_ENGINES-1:0] engine_art_due;
  reg [NUM_ENGINES*SEQ_W-1:0] engine_seq;
  reg [NUM_ENGINES-1:0] ready_q;
  reg [NUM_ENGINES-1:0] art_wait_q;
  reg [NUM_ENGINES*NUM_STABS-1:0] art_below_q;
  reg [NUM_ENGINES*NUM_STABS-1:0] art_above_q;
  reg [NUM_ENGINES-1:0] art_invalid_q;

  // frame output
  reg [SEQ_W-1:0] commit_seq;

  // slot table as the specification describes it
  reg [RING_SLOTS-1:0] spec_alloc;
  reg [RING_SLOTS-1:0] spec_seam;
  reg [RING_SLOTS-1:0] spec_first;
  reg [RING_SLOTS-1:0] spec_last;
  reg [RING_SLOTS-1:0] spec_closed;
  reg [RING_SLOTS-1:0] spec_dispatched;
  reg [RING_SLOTS-1:0] spec_done;
  reg [RING_SLOTS-1:0] spec_lower_done;
  reg [RING_SLOTS-1:0] spec_upper_done;
  reg [RING_SLOTS*DCOUNT_W-1:0] bank_count_q;
  reg [RING_SLOTS-1:0] bank_overflow_q;
  reg [RING_SLOTS-1:0] closed_q;

  // load in progress
  reg loading;
  reg [NUM_ENGINES-1:0] load_engine;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  wire [RING_SLOTS-1:0] slot_free;
  wire store_rd_valid;
  wire [SLOT_W-1:0] store_rd_slot;
  wire [DEFECT_W-1:0] store_rd_addr;
  wire [NUM_ENGINES-1:0] desc_valid;
  wire desc_type;
  wire [SEQ_W-1:0] desc_seq;
  wire [SEGIDX_W-1:0] desc_index;
  wire [WROUND_W-1:0] desc_rounds;
  wire desc_open_below;
  wire desc_open_above;
  wire [WROUND_W-1:0] desc_core_first;
  wire [WROUND_W-1:0] desc_core_last;
  wire [WEIGHT_W-1:0] desc_ws;
  wire [WEIGHT_W-1:0] desc_wt;
  wire desc_last;
  wire [REASON_W-1:0] desc_reason;
  wire [NUM_ENGINES-1:0] def_valid;
  wire [WROUND_W-1:0] def_round;
  wire [STAB_W-1:0] def_stab;
  wire def_end;
  wire [NUM_ENGINES-1:0] art_ready;
  wire [3:0] windows_waiting;
  wire [SLOT_W:0] ring_occupancy;

  cq_dispatcher #(
      .D          (D),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) dispatcher (
      .clk                (clk),
      .rst_n              (rst_n),
      .seg_open_valid     (seg_open_valid),
      .seg_open_seq       (open_seq),
      .seg_open_first     (seg_open_first),
      .seg_open_index     (seg_open_index),
      .seg_open_ws        (seg_open_ws),
      .seg_open_wt        (seg_open_wt),
      .seg_close_valid    (seg_close_valid),
      .seg_close_seq      (active_seq),
      .seg_close_rounds   (seg_close_rounds),
      .seg_close_last     (seg_close_last),
      .seg_close_protocol (seg_close_protocol),
      .slot_free          (slot_free),
      .store_rd_valid     (store_rd_valid),
      .store_rd_slot      (store_rd_slot),
      .store_rd_addr      (store_rd_addr),
      .store_rd_data_valid(read_q),
      .store_rd_round     (store_rd_round),
      .store_rd_stab      (store_rd_stab),
      .bank_count         (bank_count),
      .bank_overflow      (bank_overflow),
      .desc_valid         (desc_valid),
      .desc_ready         (desc_ready),
      .desc_type          (desc_type),
      .desc_seq           (desc_seq),
      .desc_index         (desc_index),
      .desc_rounds        (desc_rounds),
      .desc_open_below    (desc_open_below),
      .desc_open_above    (desc_open_above),
      .desc_core_first    (desc_core_first),
      .desc_core_last     (desc_core_last),
      .desc_ws            (desc_ws),
      .desc_wt            (desc_wt),
      .desc_last          (desc_last),
      .desc_reason        (desc_reason),
      .def_valid          (def_valid),
      .def_ready          (def_ready),
      .def_round          (def_round),
      .def_stab           (def_stab),
      .def_end            (def_end),
      .art_valid          (art_valid),
      .art_ready          (art_ready),
      .art_seq            (engine_seq),
      .art_invalid        (art_invalid),
      .art_below          (art_below),
      .art_above          (art_above),
      .commit_valid       (commit_valid),
      .commit_seq         (commit_seq),
      .windows_waiting    (windows_waiting),
      .ring_occupancy     (ring_occupancy)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function [SLOT_W-1:0] slot_of;
    input [SEQ_W-1:0] seq;
    begin
      slot_of = seq[SLOT_W-1:0];
    end
  endfunction

  // newest sequence number admitted into a slot
  function [SEQ_W-1:0] seq_in;
    input [SLOT_W-1:0] slot;
    reg [ SEQ_W-1:0] newest;
    reg [SLOT_W-1:0] back;
    begin
      newest = open_seq - 1'b1;
      back   = newest[SLOT_W-1:0] - slot;
      seq_in = newest - {{(SEQ_W - SLOT_W) {1'b0}}, back};
    end
  endfunction

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  wire    [NUM_ENGINES-1:0] desc_taken = desc_valid & desc_ready;
  wire    [NUM_ENGINES-1:0] def_taken = def_valid & def_ready;
  wire    [NUM_ENGINES-1:0] art_taken = art_valid & art_ready;
  wire    [     SLOT_W-1:0] open_slot = slot_of(open_seq);
  wire    [     SLOT_W-1:0] close_slot = slot_of(active_seq);
  wire    [     SLOT_W-1:0] commit_slot = slot_of(commit_seq);
  wire    [     SLOT_W-1:0] commit_prev = slot_of(commit_seq - 1'b1);
  wire    [     SLOT_W-1:0] desc_slot = slot_of(desc_seq);
  wire    [      SEQ_W-1:0] desc_ahead = open_seq - desc_seq;

  // ==========================================================================
  // Neighbour rules
  // ==========================================================================

  always @(*) begin : b_neighbours
    integer engine;
    integer slot;

    if (!started) assume (!rst_n);

    // ingest admits into a free slot and closes what it opened
    if (seg_open_valid) begin
      assume (rst_n);
      assume (!seg_active || seg_close_valid);
      assume (slot_free[open_slot]);
      assume (seg_open_ws >= 3'd1 && seg_open_ws <= 3'd4);
      assume (seg_open_wt >= 3'd1 && seg_open_wt <= 3'd4);
    end
    if (seg_close_valid) begin
      assume (rst_n);
      assume (seg_active);
      assume (seg_close_rounds >= 1 && seg_close_rounds <= D);
      if (seg_close_rounds != D) assume (seg_close_last);
      if (seg_close_protocol) assume (seg_close_last);
    end

    // the store holds a closed bank still
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin
      assume (bank_count[slot*DCOUNT_W+:DCOUNT_W] <= MAX_DEFECTS);
      if (rst_n && closed_q[slot] && spec_closed[slot]) begin
        assume (bank_count[slot*DCOUNT_W+:DCOUNT_W] == bank_count_q[slot*DCOUNT_W+:DCOUNT_W]);
        assume (bank_overflow[slot] == bank_overflow_q[slot]);
      end
    end
    assume (store_rd_round < D);
    assume (store_rd_stab < NUM_STABS);

    // engines: ready only while idle, and ready stays up until a descriptor
    // is taken; defects only while loading; vectors once per A window, held
    // until taken; finish only after the vectors went out
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
      if (desc_ready[engine]) assume (!engine_busy[engine] && rst_n);
      if (rst_n && ready_q[engine]) assume (desc_ready[engine]);
      if (def_ready[engine]) assume (engine_busy[engine] && !engine_loaded[engine]);
      if (art_valid[engine]) begin
        assume (engine_busy[engine] && engine_loaded[engine] && engine_art_due[engine]);
      end
      if (rst_n && art_wait_q[engine]) begin
        assume (art_valid[engine]);
        assume (art_below[engine*NUM_STABS+:NUM_STABS] == art_below_q[engine*NUM_STABS+:NUM_STABS]);
        assume (art_above[engine*NUM_STABS+:NUM_STABS] == art_above_q[engine*NUM_STABS+:NUM_STABS]);
        assume (art_invalid[engine] == art_invalid_q[engine]);
      end
      if (finish[engine]) begin
        assume (rst_n && engine_busy[engine] && engine_loaded[engine] && !engine_art_due[engine]);
      end
    end

    // the reorder buffer commits in order, each after its window finished
    if (commit_valid) assume (rst_n && spec_done[commit_slot]);
  end

  // ==========================================================================
  // Harness state
  // ==========================================================================

  always @(posedge clk) begin : b_harness
    integer engine;
    read_q          <= rst_n & store_rd_valid;
    bank_count_q    <= bank_count;
    bank_overflow_q <= bank_overflow;
    closed_q        <= spec_closed;
    art_below_q     <= art_below;
    art_above_q     <= art_above;
    art_invalid_q   <= art_invalid;
    if (!rst_n) begin
      open_seq        <= {SEQ_W{1'b0}};
      seg_active      <= 1'b0;
      active_index    <= {SEGIDX_W{1'b0}};
      next_first_q    <= 1'b1;
      next_index_q    <= {SEGIDX_W{1'b0}};
      engine_busy     <= {NUM_ENGINES{1'b0}};
      engine_loaded   <= {NUM_ENGINES{1'b0}};
      engine_art_due  <= {NUM_ENGINES{1'b0}};
      ready_q         <= {NUM_ENGINES{1'b0}};
      art_wait_q      <= {NUM_ENGINES{1'b0}};
      commit_seq      <= {SEQ_W{1'b0}};
      spec_alloc      <= {RING_SLOTS{1'b0}};
      spec_closed     <= {RING_SLOTS{1'b0}};
      spec_dispatched <= {RING_SLOTS{1'b0}};
      spec_done       <= {RING_SLOTS{1'b0}};
      loading         <= 1'b0;
      load_engine     <= {NUM_ENGINES{1'b0}};
    end else begin
      ready_q    <= desc_ready & ~desc_taken;
      art_wait_q <= art_valid & ~art_ready;

      // ingest
      if (seg_close_valid) begin
        seg_active              <= 1'b0;
        next_first_q            <= seg_close_last;
        next_index_q            <= seg_close_last ? {SEGIDX_W{1'b0}} : active_index + 1'b1;
        spec_closed[close_slot] <= 1'b1;
        spec_last[close_slot]   <= seg_close_last;
      end
      if (seg_open_valid) begin
        open_seq                   <= open_seq + 1'b1;
        seg_active                 <= 1'b1;
        active_index               <= seg_open_index;
        spec_alloc[open_slot]      <= 1'b1;
        spec_seam[open_slot]       <= seg_open_index[0];
        spec_first[open_slot]      <= seg_open_first;
        spec_last[open_slot]       <= 1'b0;
        spec_closed[open_slot]     <= 1'b0;
        spec_dispatched[open_slot] <= 1'b0;
        spec_done[open_slot]       <= 1'b0;
        spec_lower_done[open_slot] <= 1'b0;
        spec_upper_done[open_slot] <= 1'b0;
      end

      // engines
      for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
        if (desc_taken[engine]) begin
          engine_busy[engine]             <= 1'b1;
          engine_core[engine]             <= (desc_type == WIN_A);
          engine_loaded[engine]           <= 1'b0;
          engine_art_due[engine]          <= (desc_type == WIN_A);
          engine_seq[engine*SEQ_W+:SEQ_W] <= desc_seq;
          spec_dispatched[desc_slot]      <= 1'b1;
        end
        if (def_taken[engine] && def_end) engine_loaded[engine] <= 1'b1;
        if (art_taken[engine]) begin
          engine_art_due[engine] <= 1'b0;
          // the A window of a core is done for the seams around it
          if (!spec_last[slot_of(engine_seq[engine*SEQ_W+:SEQ_W])])
            spec_lower_done[slot_of(engine_seq[engine*SEQ_W+:SEQ_W]+1'b1)] <= 1'b1;
          if (!spec_first[slot_of(engine_seq[engine*SEQ_W+:SEQ_W])])
            spec_upper_done[slot_of(engine_seq[engine*SEQ_W+:SEQ_W]-1'b1)] <= 1'b1;
        end
        if (finish[engine]) begin
          engine_busy[engine]                                 <= 1'b0;
          spec_done[slot_of(engine_seq[engine*SEQ_W+:SEQ_W])] <= 1'b1;
        end
      end

      // loads
      if (|desc_taken) begin
        loading     <= 1'b1;
        load_engine <= desc_taken;
      end
      if (|(def_taken & load_engine) && def_end) loading <= 1'b0;

      // commits and the release rules
      if (commit_valid) begin
        commit_seq <= commit_seq + 1'b1;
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
  // Slot rules
  // ==========================================================================

  wire desc_any = |desc_taken;
  wire core_ready = spec_last[desc_slot] || (desc_ahead >= 2 && spec_closed[slot_of(
      desc_seq+1'b1
  )]);
  wire seam_ready = spec_lower_done[desc_slot] && (spec_upper_done[desc_slot] || spec_last[desc_slot]);

  always @(posedge clk) begin
    if (rst_n && started) begin
      // admitted once, released only by the commit rules
      assert (slot_free == ~spec_alloc);

      // one descriptor at a time, to an idle engine, for a waiting window
      assert ((desc_valid & (desc_valid - 1'b1)) == {NUM_ENGINES{1'b0}});
      assert ((desc_valid & ~desc_ready) == {NUM_ENGINES{1'b0}});
      if (desc_any) begin
        assert (!loading);
        assert (spec_alloc[desc_slot]);
        assert (desc_ahead >= 1 && desc_ahead <= RING_SLOTS);
        assert (spec_closed[desc_slot]);
        assert (!spec_dispatched[desc_slot]);
        assert (desc_type == (spec_seam[desc_slot] ? WIN_B : WIN_A));
        if (spec_seam[desc_slot])
          assert (seam_ready);
          else assert (core_ready);
      end

      // one load at a time, to the engine that took the descriptor
      assert ((def_valid & (def_valid - 1'b1)) == {NUM_ENGINES{1'b0}});
      if (|def_valid) assert (loading && def_valid == load_engine);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && started) begin
      cover (desc_any && desc_type == WIN_B);
      cover (seg_open_valid && open_seq == RING_SLOTS + 1);
    end
  end

endmodule
