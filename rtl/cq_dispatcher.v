// ============================================================================
// cq_dispatcher.v : window dispatch to the engine pool
// ============================================================================

module cq_dispatcher #(
    parameter integer D           = 17,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input                                             clk,
    input                                             rst_n,
    // segment events
    input                                             seg_open_valid,
    input  [                                    15:0] seg_open_seq,
    input                                             seg_open_first,
    input  [                                    15:0] seg_open_index,
    input  [                                     2:0] seg_open_ws,
    input  [                                     2:0] seg_open_wt,
    input                                             seg_close_valid,
    input  [                                    15:0] seg_close_seq,
    input  [                       $clog2(D + 1)-1:0] seg_close_rounds,
    input                                             seg_close_last,
    input                                             seg_close_protocol,
    output [                          RING_SLOTS-1:0] slot_free,
    // defect store read port and counts
    output                                            store_rd_valid,
    output [                  $clog2(RING_SLOTS)-1:0] store_rd_slot,
    output [                 $clog2(MAX_DEFECTS)-1:0] store_rd_addr,
    input                                             store_rd_data_valid,
    input  [                       $clog2(D + 1)-1:0] store_rd_round,
    input  [             $clog2((D * D - 1) / 2)-1:0] store_rd_stab,
    input  [RING_SLOTS*($clog2(MAX_DEFECTS) + 1)-1:0] bank_count,
    input  [                          RING_SLOTS-1:0] bank_overflow,
    // descriptor
    output [                         NUM_ENGINES-1:0] desc_valid,
    input  [                         NUM_ENGINES-1:0] desc_ready,
    output                                            desc_type,
    output [                                    15:0] desc_seq,
    output [                                    15:0] desc_index,
    output [                   $clog2(3 * D + 1)-1:0] desc_rounds,
    output                                            desc_open_below,
    output                                            desc_open_above,
    output [                   $clog2(3 * D + 1)-1:0] desc_core_first,
    output [                   $clog2(3 * D + 1)-1:0] desc_core_last,
    output [                                     2:0] desc_ws,
    output [                                     2:0] desc_wt,
    output                                            desc_last,
    output [                                     4:0] desc_reason,
    // defect stream
    output [                         NUM_ENGINES-1:0] def_valid,
    input  [                         NUM_ENGINES-1:0] def_ready,
    output [                   $clog2(3 * D + 1)-1:0] def_round,
    output [             $clog2((D * D - 1) / 2)-1:0] def_stab,
    output                                            def_end,
    // artificial vectors from A windows
    input  [                         NUM_ENGINES-1:0] art_valid,
    output [                         NUM_ENGINES-1:0] art_ready,
    input  [                      NUM_ENGINES*16-1:0] art_seq,
    input  [                         NUM_ENGINES-1:0] art_invalid,
    input  [       NUM_ENGINES*((D * D - 1) / 2)-1:0] art_below,
    input  [       NUM_ENGINES*((D * D - 1) / 2)-1:0] art_above,
    // commit from the frame output
    input                                             commit_valid,
    input  [                                    15:0] commit_seq,
    // status
    output [                                     3:0] windows_waiting,
    output [                    $clog2(RING_SLOTS):0] ring_occupancy
);

  // verilator lint_off UNUSEDPARAM
  `include "cq_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // --------------------------------------------------------------------------
  // Local sizes and codes
  // --------------------------------------------------------------------------
  localparam integer NUM_BANKS = 3;

  localparam [WROUND_W-1:0] SEG_ROUNDS_WIDE = D[WROUND_W-1:0];

  localparam [1:0] DISPATCH_IDLE = 2'd0;
  localparam [1:0] DISPATCH_BUILD = 2'd1;
  localparam [1:0] DISPATCH_OFFER = 2'd2;
  localparam [1:0] DISPATCH_LOAD = 2'd3;

  // --------------------------------------------------------------------------
  // Dispatch state
  // --------------------------------------------------------------------------
  reg  [                    1:0] dispatch_state_reg;
  reg  [             SLOT_W-1:0] chosen_slot_reg;
  reg  [        NUM_ENGINES-1:0] offer_engine_reg;

  // descriptor and load plan, held from build to the end of the load
  reg                            desc_type_reg;
  reg  [              SEQ_W-1:0] desc_seq_reg;
  reg  [           SEGIDX_W-1:0] desc_index_reg;
  reg  [           WROUND_W-1:0] desc_rounds_reg;
  reg                            desc_open_below_reg;
  reg                            desc_open_above_reg;
  reg  [           WROUND_W-1:0] desc_core_first_reg;
  reg  [           WROUND_W-1:0] desc_core_last_reg;
  reg  [           WEIGHT_W-1:0] desc_ws_reg;
  reg  [           WEIGHT_W-1:0] desc_wt_reg;
  reg                            desc_last_reg;
  reg  [           REASON_W-1:0] desc_reason_reg;
  reg  [          NUM_BANKS-1:0] plan_bank_used_reg;
  reg  [   NUM_BANKS*SLOT_W-1:0] plan_bank_slot_reg;
  reg  [ NUM_BANKS*WROUND_W-1:0] plan_bank_offset_reg;
  reg  [           SROUND_W-1:0] plan_last_round_reg;
  reg                            plan_first_written_reg;
  reg                            plan_last_written_reg;

  // --------------------------------------------------------------------------
  // Slot table
  // --------------------------------------------------------------------------
  wire                           pick;
  wire [             SLOT_W-1:0] pick_slot;
  wire [         RING_SLOTS-1:0] slot_alloc;
  wire [         RING_SLOTS-1:0] slot_seam;
  wire [         RING_SLOTS-1:0] slot_first;
  wire [         RING_SLOTS-1:0] slot_last;
  wire [         RING_SLOTS-1:0] slot_protocol;
  wire [         RING_SLOTS-1:0] slot_lower_done;
  wire [         RING_SLOTS-1:0] slot_lower_invalid;
  wire [         RING_SLOTS-1:0] slot_upper_done;
  wire [         RING_SLOTS-1:0] slot_upper_invalid;
  wire [   RING_SLOTS*SEQ_W-1:0] slot_seq;
  wire [RING_SLOTS*SEGIDX_W-1:0] slot_index;
  wire [RING_SLOTS*SROUND_W-1:0] slot_rounds;
  wire [RING_SLOTS*WEIGHT_W-1:0] slot_ws;
  wire [RING_SLOTS*WEIGHT_W-1:0] slot_wt;
  wire                           lower_done_valid;
  wire [             SLOT_W-1:0] lower_done_slot;
  wire                           upper_done_valid;
  wire [             SLOT_W-1:0] upper_done_slot;
  wire                           done_invalid;

  cq_dispatch_slots #(
      .D          (D),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .seg_open_valid(seg_open_valid),
      .seg_open_seq(seg_open_seq),
      .seg_open_first(seg_open_first),
      .seg_open_index(seg_open_index),
      .seg_open_ws(seg_open_ws),
      .seg_open_wt(seg_open_wt),
      .seg_close_valid(seg_close_valid),
      .seg_close_seq(seg_close_seq),
      .seg_close_rounds(seg_close_rounds),
      .seg_close_last(seg_close_last),
      .seg_close_protocol(seg_close_protocol),
      .lower_done_valid(lower_done_valid),
      .lower_done_slot(lower_done_slot),
      .upper_done_valid(upper_done_valid),
      .upper_done_slot(upper_done_slot),
      .done_invalid(done_invalid),
      .commit_valid(commit_valid),
      .commit_seq(commit_seq),
      .pick_enable(dispatch_state_reg == DISPATCH_IDLE),
      .window_held       ((dispatch_state_reg == DISPATCH_BUILD) ||
                          (dispatch_state_reg == DISPATCH_OFFER)),
      .pick(pick),
      .pick_slot(pick_slot),
      .slot_free(slot_free),
      .slot_alloc(slot_alloc),
      .slot_seam(slot_seam),
      .slot_first(slot_first),
      .slot_last(slot_last),
      .slot_protocol(slot_protocol),
      .slot_lower_done(slot_lower_done),
      .slot_lower_invalid(slot_lower_invalid),
      .slot_upper_done(slot_upper_done),
      .slot_upper_invalid(slot_upper_invalid),
      .slot_seq(slot_seq),
      .slot_index(slot_index),
      .slot_rounds(slot_rounds),
      .slot_ws(slot_ws),
      .slot_wt(slot_wt),
      .windows_waiting(windows_waiting),
      .ring_occupancy(ring_occupancy)
  );

  // --------------------------------------------------------------------------
  // Artificial vector store
  // --------------------------------------------------------------------------
  wire [NUM_STABS-1:0] first_vector;
  wire [NUM_STABS-1:0] last_vector;

  cq_dispatch_art #(
      .D          (D),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_art (
      .clk             (clk),
      .rst_n           (rst_n),
      .art_valid       (art_valid),
      .art_ready       (art_ready),
      .art_seq         (art_seq),
      .art_invalid     (art_invalid),
      .art_below       (art_below),
      .art_above       (art_above),
      .slot_alloc      (slot_alloc),
      .slot_seam       (slot_seam),
      .slot_last       (slot_last),
      .slot_seq        (slot_seq),
      .lower_done_valid(lower_done_valid),
      .lower_done_slot (lower_done_slot),
      .upper_done_valid(upper_done_valid),
      .upper_done_slot (upper_done_slot),
      .done_invalid    (done_invalid),
      .read_enable     (dispatch_state_reg == DISPATCH_BUILD),
      .read_slot       (chosen_slot_reg),
      .first_vector    (first_vector),
      .last_vector     (last_vector)
  );

  // --------------------------------------------------------------------------
  // Descriptor build
  // --------------------------------------------------------------------------
  wire [SLOT_W-1:0] chosen_prev = chosen_slot_reg - 1'b1;
  wire [SLOT_W-1:0] chosen_next = chosen_slot_reg + 1'b1;
  wire chosen_seam = slot_seam[chosen_slot_reg];
  wire has_below = !slot_first[chosen_slot_reg];
  wire has_above = !slot_last[chosen_slot_reg];
  wire above_last = slot_last[chosen_next];

  wire [SROUND_W-1:0] chosen_rounds = slot_rounds[chosen_slot_reg*SROUND_W+:SROUND_W];
  wire [SROUND_W-1:0] prev_rounds = slot_rounds[chosen_prev*SROUND_W+:SROUND_W];
  wire [SROUND_W-1:0] next_rounds = slot_rounds[chosen_next*SROUND_W+:SROUND_W];

  wire [WROUND_W-1:0] rounds_core = {{(WROUND_W - SROUND_W) {1'b0}}, chosen_rounds};
  wire [WROUND_W-1:0] rounds_below = has_below ?
      {{(WROUND_W - SROUND_W) {1'b0}}, prev_rounds} : {WROUND_W{1'b0}};
  wire [WROUND_W-1:0] rounds_above = has_above ?
      {{(WROUND_W - SROUND_W) {1'b0}}, next_rounds} : {WROUND_W{1'b0}};
  wire [WROUND_W-1:0] seg_rounds = SEG_ROUNDS_WIDE;
  wire [WROUND_W-1:0] core_first = has_below ? seg_rounds : {WROUND_W{1'b0}};

  wire a_bank = (has_below && bank_overflow[chosen_prev]) || bank_overflow[chosen_slot_reg] ||
      (has_above && bank_overflow[chosen_next]);
  wire a_protocol = (slot_last[chosen_slot_reg] && slot_protocol[chosen_slot_reg]) ||
      (has_above && above_last && slot_protocol[chosen_next]);
  wire b_neighbour = slot_lower_invalid[chosen_slot_reg] || slot_upper_invalid[chosen_slot_reg];

  reg [REASON_W-1:0] a_reason;
  reg [REASON_W-1:0] b_reason;

  always @* begin
    a_reason                   = {REASON_W{1'b0}};
    a_reason[REASON_BANK]      = a_bank;
    a_reason[REASON_PROTOCOL]  = a_protocol;
    b_reason                   = {REASON_W{1'b0}};
    b_reason[REASON_NEIGHBOUR] = b_neighbour;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_type_reg          <= WIN_A;
      desc_seq_reg           <= {SEQ_W{1'b0}};
      desc_index_reg         <= {SEGIDX_W{1'b0}};
      desc_rounds_reg        <= {WROUND_W{1'b0}};
      desc_open_below_reg    <= 1'b0;
      desc_open_above_reg    <= 1'b0;
      desc_core_first_reg    <= {WROUND_W{1'b0}};
      desc_core_last_reg     <= {WROUND_W{1'b0}};
      desc_ws_reg            <= {WEIGHT_W{1'b0}};
      desc_wt_reg            <= {WEIGHT_W{1'b0}};
      desc_last_reg          <= 1'b0;
      desc_reason_reg        <= {REASON_W{1'b0}};
      plan_bank_used_reg     <= {NUM_BANKS{1'b0}};
      plan_bank_slot_reg     <= {(NUM_BANKS * SLOT_W) {1'b0}};
      plan_bank_offset_reg   <= {(NUM_BANKS * WROUND_W) {1'b0}};
      plan_last_round_reg    <= {SROUND_W{1'b0}};
      plan_first_written_reg <= 1'b0;
      plan_last_written_reg  <= 1'b0;
    end else if (dispatch_state_reg == DISPATCH_BUILD) begin
      desc_seq_reg        <= slot_seq[chosen_slot_reg*SEQ_W+:SEQ_W];
      desc_index_reg      <= slot_index[chosen_slot_reg*SEGIDX_W+:SEGIDX_W];
      desc_ws_reg         <= slot_ws[chosen_slot_reg*WEIGHT_W+:WEIGHT_W];
      desc_wt_reg         <= slot_wt[chosen_slot_reg*WEIGHT_W+:WEIGHT_W];
      desc_last_reg       <= slot_last[chosen_slot_reg];
      plan_last_round_reg <= chosen_rounds - 1'b1;
      if (!chosen_seam) begin
        desc_type_reg          <= WIN_A;
        desc_rounds_reg        <= rounds_below + rounds_core + rounds_above;
        desc_open_below_reg    <= has_below;
        desc_open_above_reg    <= has_above && !above_last;
        desc_core_first_reg    <= core_first;
        desc_core_last_reg     <= core_first + rounds_core - 1'b1;
        desc_reason_reg        <= a_reason;
        plan_bank_used_reg     <= {has_above, 1'b1, has_below};
        plan_bank_slot_reg     <= {chosen_next, chosen_slot_reg, chosen_prev};
        plan_bank_offset_reg   <= {core_first + seg_rounds, core_first, {WROUND_W{1'b0}}};
        plan_first_written_reg <= 1'b0;
        plan_last_written_reg  <= 1'b0;
      end else begin
        desc_type_reg <= WIN_B;
        desc_rounds_reg <= rounds_core;
        desc_open_below_reg <= 1'b0;
        desc_open_above_reg <= 1'b0;
        desc_core_first_reg <= {WROUND_W{1'b0}};
        desc_core_last_reg <= rounds_core - 1'b1;
        desc_reason_reg <= b_reason;
        plan_bank_used_reg <= {{(NUM_BANKS - 1) {1'b0}}, 1'b1};
        plan_bank_slot_reg <= {chosen_slot_reg, chosen_slot_reg, chosen_slot_reg};
        plan_bank_offset_reg <= {(NUM_BANKS * WROUND_W) {1'b0}};
        plan_first_written_reg <= slot_lower_done[chosen_slot_reg] &&
            !slot_lower_invalid[chosen_slot_reg];
        plan_last_written_reg  <= slot_upper_done[chosen_slot_reg] &&
            !slot_upper_invalid[chosen_slot_reg];
      end
    end
  end

  assign desc_valid      = offer_engine_reg;
  assign desc_type       = desc_type_reg;
  assign desc_seq        = desc_seq_reg;
  assign desc_index      = desc_index_reg;
  assign desc_rounds     = desc_rounds_reg;
  assign desc_open_below = desc_open_below_reg;
  assign desc_open_above = desc_open_above_reg;
  assign desc_core_first = desc_core_first_reg;
  assign desc_core_last  = desc_core_last_reg;
  assign desc_ws         = desc_ws_reg;
  assign desc_wt         = desc_wt_reg;
  assign desc_last       = desc_last_reg;
  assign desc_reason     = desc_reason_reg;

  // --------------------------------------------------------------------------
  // Descriptor offer
  // --------------------------------------------------------------------------
  reg [NUM_ENGINES-1:0] idle_lowest;

  always @* begin : lowest_idle
    integer idle_engine;
    idle_lowest = {NUM_ENGINES{1'b0}};
    for (idle_engine = NUM_ENGINES - 1; idle_engine >= 0; idle_engine = idle_engine - 1) begin
      if (desc_ready[idle_engine]) begin
        idle_lowest              = {NUM_ENGINES{1'b0}};
        idle_lowest[idle_engine] = 1'b1;
      end
    end
  end

  wire offer_taken = |(offer_engine_reg & desc_ready);
  wire load_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch_state_reg <= DISPATCH_IDLE;
      chosen_slot_reg    <= {SLOT_W{1'b0}};
      offer_engine_reg   <= {NUM_ENGINES{1'b0}};
    end else begin
      case (dispatch_state_reg)
        DISPATCH_IDLE: begin
          if (pick) begin
            chosen_slot_reg    <= pick_slot;
            dispatch_state_reg <= DISPATCH_BUILD;
          end
        end
        DISPATCH_BUILD: dispatch_state_reg <= DISPATCH_OFFER;
        DISPATCH_OFFER: begin
          if (offer_taken) begin
            offer_engine_reg   <= {NUM_ENGINES{1'b0}};
            dispatch_state_reg <= DISPATCH_LOAD;
          end else if (offer_engine_reg == {NUM_ENGINES{1'b0}}) begin
            offer_engine_reg <= idle_lowest;
          end
        end
        default: begin
          if (load_done) dispatch_state_reg <= DISPATCH_IDLE;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Defect stream
  // --------------------------------------------------------------------------
  cq_dispatch_loader #(
      .D          (D),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_loader (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (offer_taken),
      .start_engine       (offer_engine_reg),
      .plan_type          (desc_type_reg),
      .plan_skip          (|desc_reason_reg),
      .plan_bank_used     (plan_bank_used_reg),
      .plan_bank_slot     (plan_bank_slot_reg),
      .plan_bank_offset   (plan_bank_offset_reg),
      .plan_last_round    (plan_last_round_reg),
      .plan_first_vector  (first_vector & {NUM_STABS{plan_first_written_reg}}),
      .plan_last_vector   (last_vector & {NUM_STABS{plan_last_written_reg}}),
      .done               (load_done),
      .store_rd_valid     (store_rd_valid),
      .store_rd_slot      (store_rd_slot),
      .store_rd_addr      (store_rd_addr),
      .store_rd_data_valid(store_rd_data_valid),
      .store_rd_round     (store_rd_round),
      .store_rd_stab      (store_rd_stab),
      .bank_count         (bank_count),
      .def_valid          (def_valid),
      .def_ready          (def_ready),
      .def_round          (def_round),
      .def_stab           (def_stab),
      .def_end            (def_end)
  );

endmodule
