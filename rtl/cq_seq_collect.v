// ============================================================================
// cq_seq_collect.v : readout results into round slots
// ============================================================================

module cq_seq_collect #(
    parameter integer D             = 17,
    parameter integer NUM_FEEDLINES = 80
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    // readout results
    input  wire                                     s_meas_tvalid,
    output wire                                     s_meas_tready,
    input  wire [                             31:0] s_meas_tdata,
    // time and deadline
    input  wire [                             47:0] now,
    input  wire [                             15:0] round_timeout,
    // map RAM window
    input  wire                                     map_we,
    input  wire                                     map_re,
    input  wire [                              6:0] map_addr,
    input  wire [                             87:0] map_wdata,
    output wire                                     map_rvalid,
    output wire [                             87:0] map_rdata,
    // slot allocation
    input  wire                                     alloc_valid,
    input  wire [                              7:0] alloc_tag,
    input  wire                                     alloc_final,
    input  wire                                     alloc_first,
    input  wire                                     alloc_slip,
    input  wire                                     alloc_basis,
    input  wire                                     alloc_mode,
    input  wire [                             15:0] alloc_exp,
    output wire [                              3:0] slot_busy,
    input  wire                                     abort,
    input  wire                                     close_valid,
    input  wire                                     close_first,
    input  wire                                     close_basis,
    input  wire                                     close_mode,
    input  wire [                             15:0] close_exp,
    // trigger reports
    input  wire                                     trig_valid,
    input  wire [                              7:0] trig_tag,
    input  wire                                     trig_late,
    // condition reads of the latest results
    input  wire [$clog2(D * D + (D * D - 1)) - 1:0] core_rd_qid,
    output wire                                     core_rd_valid,
    output wire                                     core_rd_value,
    output wire [                              3:0] core_rd_rtag,
    input  wire [$clog2(D * D + (D * D - 1)) - 1:0] queue_rd_qid,
    output wire                                     queue_rd_valid,
    output wire                                     queue_rd_value,
    output wire [                              3:0] queue_rd_rtag,
    // formation entries
    output wire                                     form_valid,
    output wire [                              1:0] form_kind,
    output wire                                     form_discarded,
    output wire                                     form_first,
    output wire                                     form_basis,
    output wire                                     form_mode,
    output wire                                     form_timing,
    output wire                                     form_incomplete,
    output wire [                             15:0] form_exp,
    output wire [                          D*D-1:0] form_value,
    output wire [                          D*D-1:0] form_arrived,
    // counted events
    output wire [                              3:0] ev_unexpected,
    output wire [                              3:0] ev_duplicate
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer LANES      = SEQ_FEED_SLOTS;
  localparam integer SLOTS      = SEQ_ROUND_SLOTS;
  localparam integer SLOT_W     = SEQ_RSLOT_W;
  localparam integer POS_W      = SEQ_INDEX_W;
  localparam integer MAP_ADDR_W = $clog2(NUM_FEEDLINES);
  localparam integer EV_W       = 4;

  // countdown value in the cycle before a deadline
  localparam [SEQ_TIMEOUT_W-1:0] TIMER_LAST = 3;
  localparam [SEQ_TIMEOUT_W-1:0] TIMEOUT_MIN = 2;

  // sized limits and offsets
  localparam [SEQ_FEEDLINE_W:0] FEEDLINES = NUM_FEEDLINES[SEQ_FEEDLINE_W:0];
  localparam [SEQ_INDEX_W-1:0]  DATA_QUBITS    = SEQ_DATA[SEQ_INDEX_W-1:0];
  localparam [SEQ_INDEX_W-1:0]  STABILIZERS   = SEQ_STABS[SEQ_INDEX_W-1:0];
  localparam [SEQ_QID_W-1:0]    X_BASE    = SEQ_QID_X_BASE[SEQ_QID_W-1:0];
  localparam [SEQ_QID_W-1:0]    Z_BASE    = SEQ_QID_Z_BASE[SEQ_QID_W-1:0];
  // verilog_format: on

  genvar slot;
  genvar lane;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  reg  [         SLOTS-1:0] slot_valid_reg;
  reg  [     SEQ_TAG_W-1:0] slot_tag_reg         [0:SLOTS-1];
  reg  [         SLOTS-1:0] slot_final_reg;
  reg  [         SLOTS-1:0] slot_first_reg;
  reg  [         SLOTS-1:0] slot_basis_reg;
  reg  [         SLOTS-1:0] slot_mode_reg;
  reg  [         SLOTS-1:0] slot_slip_reg;
  reg  [     SEQ_EXP_W-1:0] slot_exp_reg         [0:SLOTS-1];
  reg  [         SLOTS-1:0] slot_armed_reg;
  reg  [         SLOTS-1:0] slot_late_reg;
  reg  [ SEQ_TIMEOUT_W-1:0] slot_timer_reg       [0:SLOTS-1];
  reg  [         SLOTS-1:0] slot_expired_reg;
  reg  [         SLOTS-1:0] slot_expired_old_reg;
  reg  [         SLOTS-1:0] slot_discard_reg;
  reg  [         SLOTS-1:0] slot_done_reg;
  reg  [ SEQ_SLOT_BITS-1:0] slot_value_reg       [0:SLOTS-1];
  reg  [ SEQ_SLOT_BITS-1:0] slot_arrived_reg     [0:SLOTS-1];

  // events on the slots, decoded below
  wire [         SLOTS-1:0] alloc_hit;
  wire [         SLOTS-1:0] trig_hit;
  wire [         SLOTS-1:0] discard_now;
  wire [         SLOTS-1:0] expire_now;
  wire [         SLOTS-1:0] collect_hit;
  wire [         SLOTS-1:0] done_now;
  wire [         SLOTS-1:0] handover_hit;
  wire [ SEQ_SLOT_BITS-1:0] arrived_new;
  wire [ SEQ_SLOT_BITS-1:0] value_new;

  // ==========================================================================
  // Stage 0: beat accepted, map read, slot lookup
  // ==========================================================================

  wire                      beat_take;
  wire [SEQ_FEEDLINE_W-1:0] beat_feedline;
  wire [     SEQ_TAG_W-1:0] beat_tag;
  wire [        SLOT_W-1:0] beat_slot;
  wire                      beat_in_range;
  wire [         SLOTS-1:0] slot_closed;
  wire                      beat_hit;

  assign s_meas_tready = rst_n;
  assign beat_take = s_meas_tvalid & rst_n;
  assign beat_feedline = s_meas_tdata[MEAS_FEED_LSB+:SEQ_FEEDLINE_W];
  assign beat_tag = s_meas_tdata[MEAS_TAG_LSB+:SEQ_TAG_W];
  assign beat_slot = beat_tag[SLOT_W-1:0];
  assign beat_in_range = {1'b0, beat_feedline} < FEEDLINES;

  // A slot closed by its deadline or by an abort in this cycle already
  // refuses this beat. A completion is seen in stage 2, where the beats
  // before it have been counted.
  assign slot_closed = slot_expired_reg | slot_discard_reg | discard_now | slot_done_reg;
  assign beat_hit = slot_valid_reg[beat_slot] && slot_tag_reg[beat_slot] == beat_tag &&
      !slot_closed[beat_slot];

  // The register block reads the map only while no slot is open, when no
  // beat needs its entry, so its read takes the port.
  wire                  map_read;
  wire [MAP_ADDR_W-1:0] map_raddr;
  wire [     MAP_W-1:0] map_entry;
  reg  [     MAP_W-1:0] map_store;

  // Index bits above SEQ_INDEX_W are not stored.
  always @(*) begin : b_map_store
    integer field;

    map_store = {MAP_W{1'b0}};
    for (field = 0; field < LANES; field = field + 1) begin
      map_store[field*MAP_SLOT_W+:SEQ_INDEX_W]   = map_wdata[field*MAP_FIELD_W+:SEQ_INDEX_W];
      map_store[field*MAP_SLOT_W+SEQ_INDEX_W+:2] = map_wdata[field*MAP_FIELD_W+MAP_FIELD_ROLE+:2];
    end
  end

  assign map_read  = (beat_take & beat_in_range) | map_re;
  assign map_raddr = map_re ? map_addr[MAP_ADDR_W-1:0] : beat_feedline[MAP_ADDR_W-1:0];

  cq_ram_1r1w #(
      .WIDTH(MAP_W),
      .DEPTH(NUM_FEEDLINES),
      .HOLD (0)
  ) u_map_ram (
      .clk  (clk),
      .re   (map_read),
      .raddr(map_raddr),
      .rdata(map_entry),
      .we   (map_we),
      .waddr(map_addr[MAP_ADDR_W-1:0]),
      .wdata(map_store)
  );

  reg                  s1_valid_reg;
  reg                  s1_in_range_reg;
  reg                  s1_hit_reg;
  reg                  s1_final_reg;
  reg [    SLOT_W-1:0] s1_slot_reg;
  reg [SEQ_RTAG_W-1:0] s1_rtag_reg;
  reg [     LANES-1:0] s1_mask_reg;
  reg [     LANES-1:0] s1_bits_reg;
  reg                  s1_apb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_apb_reg   <= 1'b0;
    end else begin
      s1_valid_reg <= beat_take;
      s1_apb_reg   <= map_re;
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      s1_in_range_reg <= beat_in_range;
      s1_hit_reg      <= beat_hit;
      s1_final_reg    <= slot_final_reg[beat_slot];
      s1_slot_reg     <= beat_slot;
      s1_rtag_reg     <= beat_tag[SEQ_RTAG_W-1:0];
      s1_mask_reg     <= s_meas_tdata[MEAS_MASK_LSB+:LANES];
      s1_bits_reg     <= s_meas_tdata[MEAS_BITS_LSB+:LANES];
    end
  end

  // ==========================================================================
  // Stage 1: map entry to bit positions and qubits
  // ==========================================================================

  wire [           LANES-1:0] s1_lane_valid;
  wire [           LANES-1:0] s1_eligible;
  wire [           LANES-1:0] s1_unique;
  wire [     LANES*POS_W-1:0] s1_pos;
  wire [ LANES*SEQ_QID_W-1:0] s1_qid;
  wire [LANES*MAP_SLOT_W-1:0] s1_key;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_map
      wire [            1:0] role;
      wire [SEQ_INDEX_W-1:0] index;
      wire                   is_data;
      wire                   role_ok;
      wire                   index_ok;

      assign role = map_entry[lane*MAP_SLOT_W+SEQ_INDEX_W+:2];
      assign index = map_entry[lane*MAP_SLOT_W+:SEQ_INDEX_W];
      assign is_data = role == ROLE_DATA;
      assign role_ok = s1_final_reg ? is_data : (role == ROLE_X || role == ROLE_Z);
      assign index_ok = is_data ? index < DATA_QUBITS : index < STABILIZERS;

      assign s1_lane_valid[lane] = s1_valid_reg & s1_mask_reg[lane];
      assign s1_eligible[lane] = s1_lane_valid[lane] & s1_in_range_reg & s1_hit_reg & role_ok &
          index_ok;
      assign s1_key[lane*MAP_SLOT_W+:MAP_SLOT_W] = {role, index};

      assign s1_pos[lane*POS_W+:POS_W] = (role == ROLE_Z) ? index + STABILIZERS : index;
      assign s1_qid[lane*SEQ_QID_W+:SEQ_QID_W] = qid_of(role, index);
    end
  endgenerate

  // Only the first of several lanes naming one qubit can set its bit.
  reg [LANES-1:0] repeat_lane;

  always @(*) begin : b_repeat
    integer this_lane;
    integer prior;

    repeat_lane = {LANES{1'b0}};
    for (this_lane = 1; this_lane < LANES; this_lane = this_lane + 1) begin
      for (prior = 0; prior < this_lane; prior = prior + 1) begin
        if (s1_eligible[prior] &&
            s1_key[prior*MAP_SLOT_W+:MAP_SLOT_W] == s1_key[this_lane*MAP_SLOT_W+:MAP_SLOT_W]) begin
          repeat_lane[this_lane] = 1'b1;
        end
      end
    end
  end

  assign s1_unique = s1_eligible & ~repeat_lane;

  // register answer of the map window
  reg             map_rvalid_reg;
  reg [MAP_W-1:0] map_rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_rvalid_reg <= 1'b0;
      map_rdata_reg  <= {MAP_W{1'b0}};
    end else begin
      map_rvalid_reg <= s1_apb_reg;
      if (s1_apb_reg) map_rdata_reg <= map_entry;
    end
  end

  // Index bits that are not stored read back as zero.
  reg [MAP_ENTRY_W-1:0] map_fields;

  always @(*) begin : b_map_fields
    integer field;

    map_fields = {MAP_ENTRY_W{1'b0}};
    for (field = 0; field < LANES; field = field + 1) begin
      map_fields[field*MAP_FIELD_W+:SEQ_INDEX_W] = map_rdata_reg[field*MAP_SLOT_W+:SEQ_INDEX_W];
      map_fields[field*MAP_FIELD_W+MAP_FIELD_ROLE+:2] =
          map_rdata_reg[field*MAP_SLOT_W+SEQ_INDEX_W+:2];
    end
  end

  assign map_rvalid = map_rvalid_reg;
  assign map_rdata  = map_fields;

  reg                       s2_valid_reg;
  reg                       s2_live_reg;
  reg                       s2_done_reg;
  reg [         SLOT_W-1:0] s2_slot_reg;
  reg [     SEQ_RTAG_W-1:0] s2_rtag_reg;
  reg [          LANES-1:0] s2_lane_valid_reg;
  reg [          LANES-1:0] s2_eligible_reg;
  reg [          LANES-1:0] s2_unique_reg;
  reg [          LANES-1:0] s2_bits_reg;
  reg [    LANES*POS_W-1:0] s2_pos_reg;
  reg [LANES*SEQ_QID_W-1:0] s2_qid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg      <= 1'b0;
      s2_live_reg       <= 1'b0;
      s2_done_reg       <= 1'b0;
      s2_lane_valid_reg <= {LANES{1'b0}};
      s2_eligible_reg   <= {LANES{1'b0}};
      s2_unique_reg     <= {LANES{1'b0}};
    end else begin
      s2_valid_reg      <= s1_valid_reg;
      s2_live_reg       <= s1_valid_reg & s1_hit_reg & s1_in_range_reg;
      s2_done_reg       <= slot_done_reg[s1_slot_reg] | done_now[s1_slot_reg];
      s2_lane_valid_reg <= s1_lane_valid;
      s2_eligible_reg   <= s1_eligible;
      s2_unique_reg     <= s1_unique;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_slot_reg <= s1_slot_reg;
      s2_rtag_reg <= s1_rtag_reg;
      s2_bits_reg <= s1_bits_reg;
      s2_pos_reg  <= s1_pos;
      s2_qid_reg  <= s1_qid;
    end
  end

  // ==========================================================================
  // Stage 2: slot update, completion, result classes
  // ==========================================================================

  wire                     s2_open;
  wire [        LANES-1:0] s2_take;
  wire [        LANES-1:0] s2_accept;
  wire [        LANES-1:0] s2_duplicate;
  wire [        LANES-1:0] s2_unexpected;
  wire [SEQ_SLOT_BITS-1:0] s2_arrived;
  wire [SEQ_SLOT_BITS-1:0] s2_value;
  wire                     s2_final;
  wire                     s2_complete;
  reg  [SEQ_SLOT_BITS-1:0] set_bits;
  reg  [SEQ_SLOT_BITS-1:0] set_value;

  // A completion by an earlier beat closes the slot for this one. The done
  // flag of the slot is looked up a stage early, with the completion of the
  // beat ahead forwarded, to keep the lookup off the completion path.
  assign s2_open    = s2_live_reg & ~s2_done_reg;
  assign s2_take    = s2_unique_reg & {LANES{s2_open}};
  assign s2_arrived = slot_arrived_reg[s2_slot_reg];
  assign s2_value   = slot_value_reg[s2_slot_reg];
  assign s2_final   = slot_final_reg[s2_slot_reg];

  always @(*) begin : b_set
    integer set_lane;

    set_bits  = {SEQ_SLOT_BITS{1'b0}};
    set_value = {SEQ_SLOT_BITS{1'b0}};
    for (set_lane = 0; set_lane < LANES; set_lane = set_lane + 1) begin
      if (s2_take[set_lane]) begin
        set_bits[s2_pos_reg[set_lane*POS_W+:POS_W]]  = 1'b1;
        set_value[s2_pos_reg[set_lane*POS_W+:POS_W]] = s2_bits_reg[set_lane];
      end
    end
  end

  // Completion is taken from the bits themselves, not from the classes, so
  // it does not wait for the arrival lookups. Value bits of results not yet
  // arrived are zero.
  assign arrived_new = s2_arrived | set_bits;
  assign value_new   = s2_value | (set_value & ~s2_arrived);
  assign s2_complete = (&arrived_new[SEQ_ANCILLAS-1:0]) & (arrived_new[SEQ_DATA-1] | ~s2_final);

  // Lanes that take no bit may hold any position, so the lookup is padded to
  // every position.
  localparam integer POS_SPAN = 1 << POS_W;

  wire [POS_SPAN-1:0] s2_arrived_span;

  assign s2_arrived_span = {{(POS_SPAN - SEQ_SLOT_BITS) {1'b0}}, s2_arrived};

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_class
      wire seen;

      assign seen                = s2_arrived_span[s2_pos_reg[lane*POS_W+:POS_W]];

      assign s2_accept[lane]     = s2_take[lane] & ~seen;
      assign s2_duplicate[lane]  = s2_eligible_reg[lane] & s2_open & ~s2_accept[lane];
      assign s2_unexpected[lane] = s2_lane_valid_reg[lane] & ~(s2_eligible_reg[lane] & s2_open);
    end
  endgenerate

  reg [          LANES-1:0] s3_accept_reg;
  reg [          LANES-1:0] s3_duplicate_reg;
  reg [          LANES-1:0] s3_unexpected_reg;
  reg [          LANES-1:0] s3_bits_reg;
  reg [     SEQ_RTAG_W-1:0] s3_rtag_reg;
  reg [LANES*SEQ_QID_W-1:0] s3_qid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_accept_reg     <= {LANES{1'b0}};
      s3_duplicate_reg  <= {LANES{1'b0}};
      s3_unexpected_reg <= {LANES{1'b0}};
    end else begin
      s3_accept_reg     <= s2_accept;
      s3_duplicate_reg  <= s2_duplicate;
      s3_unexpected_reg <= s2_unexpected;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_bits_reg <= s2_bits_reg;
      s3_rtag_reg <= s2_rtag_reg;
      s3_qid_reg  <= s2_qid_reg;
    end
  end

  // ==========================================================================
  // Stage 3: latest results and counts
  // ==========================================================================

  cq_seq_result_table #(
      .D(D)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_valid      (s3_accept_reg),
      .wr_qid        (s3_qid_reg),
      .wr_value      (s3_bits_reg),
      .wr_rtag       (s3_rtag_reg),
      .clear_valid   (alloc_valid),
      .clear_rtag    (alloc_tag[SEQ_RTAG_W-1:0]),
      .core_rd_qid   (core_rd_qid),
      .core_rd_valid (core_rd_valid),
      .core_rd_value (core_rd_value),
      .core_rd_rtag  (core_rd_rtag),
      .queue_rd_qid  (queue_rd_qid),
      .queue_rd_valid(queue_rd_valid),
      .queue_rd_value(queue_rd_value),
      .queue_rd_rtag (queue_rd_rtag)
  );

  reg [EV_W-1:0] ev_unexpected_reg;
  reg [EV_W-1:0] ev_duplicate_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_unexpected_reg <= {EV_W{1'b0}};
      ev_duplicate_reg  <= {EV_W{1'b0}};
    end else begin
      ev_unexpected_reg <= count_ones(s3_unexpected_reg);
      ev_duplicate_reg  <= count_ones(s3_duplicate_reg);
    end
  end

  assign ev_unexpected = ev_unexpected_reg;
  assign ev_duplicate  = ev_duplicate_reg;

  // ==========================================================================
  // Formation order
  // ==========================================================================
  // The head is the next tag to hand over. A slot is picked in the cycle
  // after its close and handed over in the next one, so a completion found
  // in stage 2 feeds the pick directly.

  reg  [SEQ_TAG_W-1:0] head_tag_reg;
  reg  [SEQ_TAG_W-1:0] next_tag_reg;
  reg                  close_pending_reg;
  reg  [SEQ_TAG_W-1:0] close_tag_reg;
  reg                  close_first_reg;
  reg                  close_basis_reg;
  reg                  close_mode_reg;
  reg  [SEQ_EXP_W-1:0] close_exp_reg;
  reg                  form_valid_reg;
  reg                  form_slot_entry_reg;
  reg  [   SLOT_W-1:0] form_slot_reg;

  wire [   SLOT_W-1:0] head_slot;
  wire                 head_here;
  wire                 head_done;
  wire                 head_ready;
  wire                 close_here;
  wire                 pick_slot;

  assign head_slot = head_tag_reg[SLOT_W-1:0];
  assign head_here = slot_valid_reg[head_slot] && slot_tag_reg[head_slot] == head_tag_reg;
  assign head_done = slot_done_reg[head_slot] | done_now[head_slot];
  assign head_ready = head_here &
      (head_done | slot_expired_old_reg[head_slot] | slot_discard_reg[head_slot]);
  assign close_here = close_pending_reg && head_tag_reg == close_tag_reg;

  assign pick_slot = ~close_here & head_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_tag_reg      <= {SEQ_TAG_W{1'b0}};
      next_tag_reg      <= {SEQ_TAG_W{1'b0}};
      close_pending_reg <= 1'b0;
      close_tag_reg     <= {SEQ_TAG_W{1'b0}};
    end else begin
      if (pick_slot) head_tag_reg <= head_tag_reg + 1'b1;
      if (alloc_valid) next_tag_reg <= alloc_tag + 1'b1;
      if (close_valid) begin
        close_pending_reg <= 1'b1;
        close_tag_reg     <= alloc_valid ? alloc_tag + 1'b1 : next_tag_reg;
      end else if (close_here) begin
        close_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (close_valid) begin
      close_first_reg <= close_first;
      close_basis_reg <= close_basis;
      close_mode_reg  <= close_mode;
      close_exp_reg   <= close_exp;
    end
  end

  // ==========================================================================
  // Formation entry
  // ==========================================================================
  // The entry registers follow the head slot in every cycle, and form_valid
  // says when they hold a picked entry. The former takes every entry.

  reg  [              1:0] form_kind_reg;
  reg                      form_discarded_reg;
  reg                      form_first_reg;
  reg                      form_basis_reg;
  reg                      form_mode_reg;
  reg                      form_timing_reg;
  reg                      form_incomplete_reg;
  reg  [    SEQ_EXP_W-1:0] form_exp_reg;
  reg  [SEQ_SLOT_BITS-1:0] form_value_reg;
  reg  [SEQ_SLOT_BITS-1:0] form_arrived_reg;

  wire                     head_updating;
  wire [SEQ_SLOT_BITS-1:0] head_value;
  wire [SEQ_SLOT_BITS-1:0] head_arrived;

  assign head_updating = s2_open && s2_slot_reg == head_slot;
  assign head_value    = head_updating ? value_new : slot_value_reg[head_slot];
  assign head_arrived  = head_updating ? arrived_new : slot_arrived_reg[head_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      form_valid_reg      <= 1'b0;
      form_slot_entry_reg <= 1'b0;
    end else begin
      form_valid_reg      <= close_here | pick_slot;
      form_slot_entry_reg <= pick_slot;
    end
  end

  always @(posedge clk) begin
    form_slot_reg <= head_slot;
    if (close_here) begin
      form_kind_reg       <= FORM_CLOSE;
      form_discarded_reg  <= 1'b0;
      form_first_reg      <= close_first_reg;
      form_basis_reg      <= close_basis_reg;
      form_mode_reg       <= close_mode_reg;
      form_timing_reg     <= 1'b0;
      form_incomplete_reg <= 1'b0;
      form_exp_reg        <= close_exp_reg;
      form_value_reg      <= {SEQ_SLOT_BITS{1'b0}};
      form_arrived_reg    <= {SEQ_SLOT_BITS{1'b0}};
    end else begin
      form_kind_reg       <= slot_final_reg[head_slot] ? FORM_FINAL : FORM_SYNDROME;
      form_discarded_reg  <= slot_discard_reg[head_slot];
      form_first_reg      <= slot_first_reg[head_slot];
      form_basis_reg      <= slot_basis_reg[head_slot];
      form_mode_reg       <= slot_mode_reg[head_slot];
      form_timing_reg     <= slot_slip_reg[head_slot] | slot_late_reg[head_slot];
      form_incomplete_reg <= ~slot_discard_reg[head_slot] & ~head_done;
      form_exp_reg        <= slot_exp_reg[head_slot];
      form_value_reg      <= head_value;
      form_arrived_reg    <= head_arrived;
    end
  end

  assign form_valid      = form_valid_reg;
  assign form_kind       = form_kind_reg;
  assign form_discarded  = form_discarded_reg;
  assign form_first      = form_first_reg;
  assign form_basis      = form_basis_reg;
  assign form_mode       = form_mode_reg;
  assign form_timing     = form_timing_reg;
  assign form_incomplete = form_incomplete_reg;
  assign form_exp        = form_exp_reg;
  assign form_value      = form_value_reg;
  assign form_arrived    = form_arrived_reg;

  // ==========================================================================
  // Slot events
  // ==========================================================================

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_event
      // a report for a discarded or already armed slot is ignored
      assign trig_hit[slot] = trig_valid && trig_tag[SLOT_W-1:0] == slot &&
          slot_valid_reg[slot] && slot_tag_reg[slot] == trig_tag &&
          !slot_armed_reg[slot] && !slot_discard_reg[slot];

      // A trigger reported in this cycle was accepted by the end of B.
      assign discard_now[slot] = abort & slot_valid_reg[slot] & ~slot_armed_reg[slot] &
          ~trig_hit[slot] & ~slot_discard_reg[slot] & ~slot_done_reg[slot];

      // closed from the deadline cycle on; a timeout below 2 acts as 2
      assign expire_now[slot] = (trig_hit[slot] && round_timeout <= TIMEOUT_MIN) ||
          (slot_armed_reg[slot] && !slot_expired_reg[slot] && slot_timer_reg[slot] == TIMER_LAST);

      assign alloc_hit[slot] = alloc_valid && alloc_tag[SLOT_W-1:0] == slot;
      assign collect_hit[slot] = s2_open && s2_slot_reg == slot;
      assign done_now[slot] = collect_hit[slot] & s2_complete;
      assign handover_hit[slot] = form_valid_reg && form_slot_entry_reg && form_slot_reg == slot;
    end
  endgenerate

  assign slot_busy = slot_valid_reg;

  // ==========================================================================
  // Slot registers
  // ==========================================================================

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (!rst_n) begin
          slot_valid_reg[slot]       <= 1'b0;
          slot_armed_reg[slot]       <= 1'b0;
          slot_late_reg[slot]        <= 1'b0;
          slot_expired_reg[slot]     <= 1'b0;
          slot_expired_old_reg[slot] <= 1'b0;
          slot_discard_reg[slot]     <= 1'b0;
          slot_done_reg[slot]        <= 1'b0;
          slot_timer_reg[slot]       <= {SEQ_TIMEOUT_W{1'b0}};
          slot_tag_reg[slot]         <= {SEQ_TAG_W{1'b0}};
          slot_final_reg[slot]       <= 1'b0;
          slot_first_reg[slot]       <= 1'b0;
          slot_basis_reg[slot]       <= 1'b0;
          slot_mode_reg[slot]        <= 1'b0;
          slot_slip_reg[slot]        <= 1'b0;
          slot_exp_reg[slot]         <= {SEQ_EXP_W{1'b0}};
        end else if (alloc_hit[slot]) begin
          slot_valid_reg[slot]       <= 1'b1;
          slot_tag_reg[slot]         <= alloc_tag;
          slot_final_reg[slot]       <= alloc_final;
          slot_first_reg[slot]       <= alloc_first;
          slot_basis_reg[slot]       <= alloc_basis;
          slot_mode_reg[slot]        <= alloc_mode;
          slot_slip_reg[slot]        <= alloc_slip;
          slot_exp_reg[slot]         <= alloc_exp;
          slot_armed_reg[slot]       <= 1'b0;
          slot_late_reg[slot]        <= 1'b0;
          slot_expired_reg[slot]     <= 1'b0;
          slot_expired_old_reg[slot] <= 1'b0;
          slot_discard_reg[slot]     <= 1'b0;
          slot_done_reg[slot]        <= 1'b0;
        end else begin
          if (handover_hit[slot]) slot_valid_reg[slot] <= 1'b0;
          if (trig_hit[slot]) begin
            slot_armed_reg[slot] <= 1'b1;
            slot_late_reg[slot]  <= trig_late;
            slot_timer_reg[slot] <= round_timeout;
          end else if (slot_armed_reg[slot] && !slot_expired_reg[slot]) begin
            slot_timer_reg[slot] <= slot_timer_reg[slot] - 1'b1;
          end
          if (expire_now[slot]) slot_expired_reg[slot] <= 1'b1;
          slot_expired_old_reg[slot] <= slot_expired_reg[slot];
          if (discard_now[slot]) slot_discard_reg[slot] <= 1'b1;
          if (done_now[slot]) slot_done_reg[slot] <= 1'b1;
        end
      end

      // results, cleared by the allocation
      always @(posedge clk) begin
        if (alloc_hit[slot]) begin
          slot_value_reg[slot]   <= {SEQ_SLOT_BITS{1'b0}};
          slot_arrived_reg[slot] <= {SEQ_SLOT_BITS{1'b0}};
        end else if (collect_hit[slot]) begin
          slot_value_reg[slot]   <= value_new;
          slot_arrived_reg[slot] <= arrived_new;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Functions
  // ==========================================================================

  function [SEQ_QID_W-1:0] qid_of;
    input [1:0] role;
    input [SEQ_INDEX_W-1:0] index;
    begin
      case (role)
        ROLE_X:  qid_of = X_BASE + {1'b0, index};
        ROLE_Z:  qid_of = Z_BASE + {1'b0, index};
        default: qid_of = {1'b0, index};
      endcase
    end
  endfunction

  function [EV_W-1:0] count_ones;
    input [LANES-1:0] flags;
    integer bit_index;
    begin
      count_ones = {EV_W{1'b0}};
      for (bit_index = 0; bit_index < LANES; bit_index = bit_index + 1) begin
        count_ones = count_ones + flags[bit_index];
      end
    end
  endfunction

endmodule
