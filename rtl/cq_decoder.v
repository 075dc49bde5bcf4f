// ============================================================================
// cq_decoder.v : streaming union-find decoder top level
// ============================================================================

module cq_decoder #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // syndrome rounds
    input  wire                         s_syn_tvalid,
    output wire                         s_syn_tready,
    input  wire [(D * D - 1) / 2 - 1:0] s_syn_tdata,
    input  wire                         s_syn_tuser,
    input  wire                         s_syn_tlast,
    // frame words
    output wire                         m_frame_tvalid,
    input  wire                         m_frame_tready,
    output wire [                 31:0] m_frame_tdata,
    output wire                         m_frame_tlast,
    // registers
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [                 11:0] s_apb_paddr,
    input  wire [                 31:0] s_apb_pwdata,
    input  wire [                  3:0] s_apb_pstrb,
    output wire [                 31:0] s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr,
    output wire                         irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // configuration
  wire                              enable;
  wire [              WEIGHT_W-1:0] weight_s;
  wire [              WEIGHT_W-1:0] weight_t;

  // ingest to store
  wire                              store_open_valid;
  wire [                SLOT_W-1:0] store_open_slot;
  wire                              store_wr_valid;
  wire [                SLOT_W-1:0] store_wr_slot;
  wire [              SROUND_W-1:0] store_wr_round;
  wire [                STAB_W-1:0] store_wr_stab;

  // ingest to dispatcher
  wire [            RING_SLOTS-1:0] slot_free;
  wire                              seg_open_valid;
  wire [                 SEQ_W-1:0] seg_open_seq;
  wire                              seg_open_first;
  wire [              SEGIDX_W-1:0] seg_open_index;
  wire [              WEIGHT_W-1:0] seg_open_ws;
  wire [              WEIGHT_W-1:0] seg_open_wt;
  wire                              seg_close_valid;
  wire [                 SEQ_W-1:0] seg_close_seq;
  wire [              SROUND_W-1:0] seg_close_rounds;
  wire                              seg_close_last;
  wire                              seg_close_protocol;

  // store read port
  wire                              store_rd_valid;
  wire [                SLOT_W-1:0] store_rd_slot;
  wire [              DEFECT_W-1:0] store_rd_addr;
  wire                              store_rd_data_valid;
  wire [              SROUND_W-1:0] store_rd_round;
  wire [                STAB_W-1:0] store_rd_stab;
  wire [   RING_SLOTS*DCOUNT_W-1:0] bank_count;
  wire [            RING_SLOTS-1:0] bank_overflow;

  // descriptors
  wire [           NUM_ENGINES-1:0] desc_valid;
  wire [           NUM_ENGINES-1:0] desc_ready;
  wire                              desc_type;
  wire [                 SEQ_W-1:0] desc_seq;
  wire [              SEGIDX_W-1:0] desc_index;
  wire [              WROUND_W-1:0] desc_rounds;
  wire                              desc_open_below;
  wire                              desc_open_above;
  wire [              WROUND_W-1:0] desc_core_first;
  wire [              WROUND_W-1:0] desc_core_last;
  wire [              WEIGHT_W-1:0] desc_ws;
  wire [              WEIGHT_W-1:0] desc_wt;
  wire                              desc_last;
  wire [              REASON_W-1:0] desc_reason;

  // defect stream
  wire [           NUM_ENGINES-1:0] def_valid;
  wire [           NUM_ENGINES-1:0] def_ready;
  wire [              WROUND_W-1:0] def_round;
  wire [                STAB_W-1:0] def_stab;
  wire                              def_end;

  // engine results
  wire [           NUM_ENGINES-1:0] res_valid;
  wire [           NUM_ENGINES-1:0] res_ready;
  wire [     NUM_ENGINES*SEQ_W-1:0] res_seq;
  wire [  NUM_ENGINES*SEGIDX_W-1:0] res_index;
  wire [           NUM_ENGINES-1:0] res_type;
  wire [           NUM_ENGINES-1:0] res_last;
  wire [NUM_ENGINES*NUM_QUBITS-1:0] res_frame;
  wire [           NUM_ENGINES-1:0] res_flip;
  wire [  NUM_ENGINES*REASON_W-1:0] res_reason;

  // artificial vectors
  wire [           NUM_ENGINES-1:0] art_valid;
  wire [           NUM_ENGINES-1:0] art_ready;
  wire [     NUM_ENGINES*SEQ_W-1:0] art_seq;
  wire [           NUM_ENGINES-1:0] art_invalid;
  wire [ NUM_ENGINES*NUM_STABS-1:0] art_below;
  wire [ NUM_ENGINES*NUM_STABS-1:0] art_above;

  // engine status
  wire [           NUM_ENGINES-1:0] engines_busy;
  wire [           NUM_ENGINES-1:0] ev_overflow;
  wire [           NUM_ENGINES-1:0] ev_internal;

  // reorder head
  wire                              head_valid;
  wire [                 SEQ_W-1:0] head_seq;
  wire [              SEGIDX_W-1:0] head_index;
  wire                              head_type;
  wire                              head_last;
  wire [            NUM_QUBITS-1:0] head_frame;
  wire                              head_flip;
  wire [              REASON_W-1:0] head_reason;
  wire                              head_commit;

  // commit
  wire                              commit_valid;
  wire [                 SEQ_W-1:0] commit_seq;
  wire                              commit_invalid;

  // status
  wire [                       3:0] windows_waiting;
  wire [                  SLOT_W:0] ring_occupancy;
  wire                              busy;

  // ==========================================================================
  // Syndrome ingest
  // ==========================================================================

  cq_syn_ingest #(
      .D          (D),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_syn_ingest (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_syn_tvalid      (s_syn_tvalid),
      .s_syn_tready      (s_syn_tready),
      .s_syn_tdata       (s_syn_tdata),
      .s_syn_tuser       (s_syn_tuser),
      .s_syn_tlast       (s_syn_tlast),
      .enable            (enable),
      .weight_s          (weight_s),
      .weight_t          (weight_t),
      .slot_free         (slot_free),
      .store_open_valid  (store_open_valid),
      .store_open_slot   (store_open_slot),
      .store_wr_valid    (store_wr_valid),
      .store_wr_slot     (store_wr_slot),
      .store_wr_round    (store_wr_round),
      .store_wr_stab     (store_wr_stab),
      .seg_open_valid    (seg_open_valid),
      .seg_open_seq      (seg_open_seq),
      .seg_open_first    (seg_open_first),
      .seg_open_index    (seg_open_index),
      .seg_open_ws       (seg_open_ws),
      .seg_open_wt       (seg_open_wt),
      .seg_close_valid   (seg_close_valid),
      .seg_close_seq     (seg_close_seq),
      .seg_close_rounds  (seg_close_rounds),
      .seg_close_last    (seg_close_last),
      .seg_close_protocol(seg_close_protocol)
  );

  // ==========================================================================
  // Defect store
  // ==========================================================================

  cq_defect_store #(
      .D          (D),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_defect_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .open_valid   (store_open_valid),
      .open_slot    (store_open_slot),
      .wr_valid     (store_wr_valid),
      .wr_slot      (store_wr_slot),
      .wr_round     (store_wr_round),
      .wr_stab      (store_wr_stab),
      .rd_valid     (store_rd_valid),
      .rd_slot      (store_rd_slot),
      .rd_addr      (store_rd_addr),
      .rd_data_valid(store_rd_data_valid),
      .rd_round     (store_rd_round),
      .rd_stab      (store_rd_stab),
      .bank_count   (bank_count),
      .bank_overflow(bank_overflow)
  );

  // ==========================================================================
  // Dispatcher
  // ==========================================================================

  cq_dispatcher #(
      .D          (D),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_dispatcher (
      .clk                (clk),
      .rst_n              (rst_n),
      .seg_open_valid     (seg_open_valid),
      .seg_open_seq       (seg_open_seq),
      .seg_open_first     (seg_open_first),
      .seg_open_index     (seg_open_index),
      .seg_open_ws        (seg_open_ws),
      .seg_open_wt        (seg_open_wt),
      .seg_close_valid    (seg_close_valid),
      .seg_close_seq      (seg_close_seq),
      .seg_close_rounds   (seg_close_rounds),
      .seg_close_last     (seg_close_last),
      .seg_close_protocol (seg_close_protocol),
      .slot_free          (slot_free),
      .store_rd_valid     (store_rd_valid),
      .store_rd_slot      (store_rd_slot),
      .store_rd_addr      (store_rd_addr),
      .store_rd_data_valid(store_rd_data_valid),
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
      .art_seq            (art_seq),
      .art_invalid        (art_invalid),
      .art_below          (art_below),
      .art_above          (art_above),
      .commit_valid       (commit_valid),
      .commit_seq         (commit_seq),
      .windows_waiting    (windows_waiting),
      .ring_occupancy     (ring_occupancy)
  );

  // ==========================================================================
  // Engine pool
  // ==========================================================================

  genvar engine;
  generate
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin : g_engine
      cq_cluster_engine #(
          .D          (D),
          .CHECK_TYPE (CHECK_TYPE),
          .MAX_DEFECTS(MAX_DEFECTS),
          .RING_SLOTS (RING_SLOTS)
      ) u_engine (
          .clk            (clk),
          .rst_n          (rst_n),
          .desc_valid     (desc_valid[engine]),
          .desc_ready     (desc_ready[engine]),
          .desc_type      (desc_type),
          .desc_seq       (desc_seq),
          .desc_index     (desc_index),
          .desc_rounds    (desc_rounds),
          .desc_open_below(desc_open_below),
          .desc_open_above(desc_open_above),
          .desc_core_first(desc_core_first),
          .desc_core_last (desc_core_last),
          .desc_ws        (desc_ws),
          .desc_wt        (desc_wt),
          .desc_last      (desc_last),
          .desc_reason    (desc_reason),
          .def_valid      (def_valid[engine]),
          .def_ready      (def_ready[engine]),
          .def_round      (def_round),
          .def_stab       (def_stab),
          .def_end        (def_end),
          .res_valid      (res_valid[engine]),
          .res_ready      (res_ready[engine]),
          .res_seq        (res_seq[engine*SEQ_W+:SEQ_W]),
          .res_index      (res_index[engine*SEGIDX_W+:SEGIDX_W]),
          .res_type       (res_type[engine]),
          .res_last       (res_last[engine]),
          .res_frame      (res_frame[engine*NUM_QUBITS+:NUM_QUBITS]),
          .res_flip       (res_flip[engine]),
          .res_reason     (res_reason[engine*REASON_W+:REASON_W]),
          .art_valid      (art_valid[engine]),
          .art_ready      (art_ready[engine]),
          .art_seq        (art_seq[engine*SEQ_W+:SEQ_W]),
          .art_invalid    (art_invalid[engine]),
          .art_below      (art_below[engine*NUM_STABS+:NUM_STABS]),
          .art_above      (art_above[engine*NUM_STABS+:NUM_STABS]),
          .busy           (engines_busy[engine]),
          .overflow_event (ev_overflow[engine]),
          .internal_event (ev_internal[engine])
      );
    end
  endgenerate

  // ==========================================================================
  // Commit reorder and frame output
  // ==========================================================================

  cq_commit_reorder #(
      .D          (D),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_commit_reorder (
      .clk        (clk),
      .rst_n      (rst_n),
      .res_valid  (res_valid),
      .res_ready  (res_ready),
      .res_seq    (res_seq),
      .res_index  (res_index),
      .res_type   (res_type),
      .res_last   (res_last),
      .res_frame  (res_frame),
      .res_flip   (res_flip),
      .res_reason (res_reason),
      .head_valid (head_valid),
      .head_seq   (head_seq),
      .head_index (head_index),
      .head_type  (head_type),
      .head_last  (head_last),
      .head_frame (head_frame),
      .head_flip  (head_flip),
      .head_reason(head_reason),
      .head_commit(head_commit)
  );

  cq_frame_out #(
      .D          (D),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_frame_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_valid    (head_valid),
      .head_seq      (head_seq),
      .head_index    (head_index),
      .head_type     (head_type),
      .head_last     (head_last),
      .head_frame    (head_frame),
      .head_flip     (head_flip),
      .head_reason   (head_reason),
      .head_commit   (head_commit),
      .commit_valid  (commit_valid),
      .commit_seq    (commit_seq),
      .commit_invalid(commit_invalid),
      .m_frame_tvalid(m_frame_tvalid),
      .m_frame_tready(m_frame_tready),
      .m_frame_tdata (m_frame_tdata),
      .m_frame_tlast (m_frame_tlast)
  );

  // ==========================================================================
  // Register events
  // ==========================================================================

  reg  [RING_SLOTS-1:0] bank_overflow_reg;
  wire                  ev_bank;
  wire                  ev_protocol;
  wire                  ev_stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_overflow_reg <= {RING_SLOTS{1'b0}};
    end else begin
      bank_overflow_reg <= bank_overflow;
    end
  end

  assign ev_bank     = |(bank_overflow & ~bank_overflow_reg);
  assign ev_protocol = seg_close_valid & seg_close_protocol;
  assign ev_stall    = rst_n & s_syn_tvalid & ~s_syn_tready;
  assign busy        = (ring_occupancy != {(SLOT_W + 1) {1'b0}}) | (|engines_busy);

  // ==========================================================================
  // Registers
  // ==========================================================================

  cq_apb_regs #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_apb_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .enable           (enable),
      .weight_s         (weight_s),
      .weight_t         (weight_t),
      .busy             (busy),
      .engines_busy     (engines_busy),
      .ring_occupancy   (ring_occupancy),
      .windows_waiting  (windows_waiting),
      .ev_overflow      (ev_overflow),
      .ev_internal      (ev_internal),
      .ev_bank          (ev_bank),
      .ev_protocol      (ev_protocol),
      .ev_commit        (commit_valid),
      .ev_commit_invalid(commit_invalid),
      .ev_stall         (ev_stall),
      .irq              (irq)
  );

endmodule
