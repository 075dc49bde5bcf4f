// ============================================================================
// cq_defect_store.v : per-slot defect banks with counts
// ============================================================================

module cq_defect_store #(
    parameter integer D           = 17,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    // open and write from ingest
    input  wire                                          open_valid,
    input  wire [                $clog2(RING_SLOTS)-1:0] open_slot,
    input  wire                                          wr_valid,
    input  wire [                $clog2(RING_SLOTS)-1:0] wr_slot,
    input  wire [                     $clog2(D + 1)-1:0] wr_round,
    input  wire [           $clog2((D * D - 1) / 2)-1:0] wr_stab,
    // read port
    input  wire                                          rd_valid,
    input  wire [                $clog2(RING_SLOTS)-1:0] rd_slot,
    input  wire [               $clog2(MAX_DEFECTS)-1:0] rd_addr,
    output wire                                          rd_data_valid,
    output wire [                     $clog2(D + 1)-1:0] rd_round,
    output wire [           $clog2((D * D - 1) / 2)-1:0] rd_stab,
    // bank state
    output wire [RING_SLOTS*($clog2(MAX_DEFECTS)+1)-1:0] bank_count,
    output wire [                        RING_SLOTS-1:0] bank_overflow
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_W = SROUND_W + STAB_W;

  // Four entries share a RAM word, so narrow entries fill the 64-bit
  // register-file macros instead of leaving most of each word unused.
  localparam integer LANE_W = 2;
  localparam integer LANES = 1 << LANE_W;
  localparam integer WORD_W = LANES * ENTRY_W;
  localparam integer STAGE_W = (LANES - 1) * ENTRY_W;
  localparam integer WORDS = MAX_DEFECTS / LANES;
  localparam integer FULL_COUNT = MAX_DEFECTS;
  localparam [DCOUNT_W-1:0] BANK_FULL = FULL_COUNT[DCOUNT_W-1:0];

  // ==========================================================================
  // Write admission
  // ==========================================================================
  // An open in the same cycle as a write to the same bank counts as coming
  // first, so the write lands at entry 0.

  wire [RING_SLOTS*DCOUNT_W-1:0] slot_counts;
  wire [         RING_SLOTS-1:0] slot_overflows;

  wire [           DCOUNT_W-1:0] wr_count_held;
  wire [           DCOUNT_W-1:0] wr_count;
  wire                           wr_room;
  wire                           wr_accept;

  assign wr_count_held = slot_counts[wr_slot*DCOUNT_W+:DCOUNT_W];
  assign wr_count      = (open_valid && open_slot == wr_slot) ? {DCOUNT_W{1'b0}} : wr_count_held;
  assign wr_room       = (wr_count != BANK_FULL);
  assign wr_accept     = wr_valid & wr_room;

  // ==========================================================================
  // Word assembly
  // ==========================================================================
  // Entries are appended, so a write rewrites its whole word from the lanes
  // staged since the word began. A read never needs the staging registers.

  wire [LANE_W-1:0] wr_lane;
  wire [ENTRY_W-1:0] wr_entry;
  wire [RING_SLOTS*STAGE_W-1:0] slot_stages;
  reg [STAGE_W-1:0] wr_stage;
  reg [WORD_W-1:0] wr_word;

  assign wr_lane  = wr_count[LANE_W-1:0];
  assign wr_entry = {wr_round, wr_stab};

  integer stage_bank;
  integer word_lane;

  always @(*) begin
    wr_stage = {STAGE_W{1'b0}};
    for (stage_bank = 0; stage_bank < RING_SLOTS; stage_bank = stage_bank + 1) begin
      if (wr_slot == stage_bank[SLOT_W-1:0]) wr_stage = slot_stages[stage_bank*STAGE_W+:STAGE_W];
    end
  end

  always @(*) begin
    wr_word = {WORD_W{1'b0}};
    for (word_lane = 0; word_lane < LANES; word_lane = word_lane + 1) begin
      if (wr_lane == word_lane[LANE_W-1:0]) wr_word[word_lane*ENTRY_W+:ENTRY_W] = wr_entry;
      else if (word_lane < LANES - 1 && wr_lane > word_lane[LANE_W-1:0])
        wr_word[word_lane*ENTRY_W+:ENTRY_W] = wr_stage[word_lane*ENTRY_W+:ENTRY_W];
    end
  end

  // ==========================================================================
  // Counts and overflow flags
  // ==========================================================================

  genvar slot;
  generate
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : g_count
      wire                open_hit = open_valid && open_slot == slot;
      wire                wr_hit = wr_valid && wr_slot == slot;
      reg  [DCOUNT_W-1:0] count_reg;
      reg                 overflow_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg    <= {DCOUNT_W{1'b0}};
          overflow_reg <= 1'b0;
        end else begin
          if (open_hit) begin
            count_reg    <= {DCOUNT_W{1'b0}};
            overflow_reg <= 1'b0;
          end
          if (wr_hit) begin
            if (wr_room) count_reg <= wr_count + 1'b1;
            else overflow_reg <= 1'b1;
          end
        end
      end

      assign slot_counts[slot*DCOUNT_W+:DCOUNT_W] = count_reg;
      assign slot_overflows[slot] = overflow_reg;

      // staged lanes of the open word
      reg [STAGE_W-1:0] stage_reg;

      always @(posedge clk) begin
        if (wr_hit && wr_room && ~&wr_lane) begin
          stage_reg[wr_lane*ENTRY_W+:ENTRY_W] <= wr_entry;
        end
      end

      assign slot_stages[slot*STAGE_W+:STAGE_W] = stage_reg;
    end
  endgenerate

  // ==========================================================================
  // Banks
  // ==========================================================================

  wire [RING_SLOTS*WORD_W-1:0] bank_rdata;

  generate
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : g_bank
      // The loader registers the read word in the cycle after the read, so
      // the bank needs no read hold.
      cq_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(WORDS),
          .HOLD (0)
      ) u_ram (
          .clk  (clk),
          .re   (rd_valid && rd_slot == slot),
          .raddr(rd_addr[DEFECT_W-1:LANE_W]),
          .rdata(bank_rdata[slot*WORD_W+:WORD_W]),
          .we   (wr_accept && wr_slot == slot),
          .waddr(wr_count[DEFECT_W-1:LANE_W]),
          .wdata(wr_word)
      );
    end
  endgenerate

  // ==========================================================================
  // Read return
  // ==========================================================================

  reg               rd_data_valid_reg;
  reg [ SLOT_W-1:0] rd_slot_reg;
  reg [ LANE_W-1:0] rd_lane_reg;
  reg [ WORD_W-1:0] rd_word;
  reg [ENTRY_W-1:0] rd_entry;

  always @(posedge clk) begin
    if (!rst_n) rd_data_valid_reg <= 1'b0;
    else rd_data_valid_reg <= rd_valid;
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      rd_slot_reg <= rd_slot;
      rd_lane_reg <= rd_addr[LANE_W-1:0];
    end
  end

  wire [RING_SLOTS-1:0] rd_pick;

  generate
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : g_pick
      assign rd_pick[slot] = (rd_slot_reg == slot);
    end
  endgenerate

  integer bank;
  integer entry_lane;

  always @(*) begin
    rd_word = {WORD_W{1'b0}};
    for (bank = 0; bank < RING_SLOTS; bank = bank + 1) begin
      rd_word = rd_word | (bank_rdata[bank*WORD_W+:WORD_W] & {WORD_W{rd_pick[bank]}});
    end
  end

  always @(*) begin
    rd_entry = {ENTRY_W{1'b0}};
    for (entry_lane = 0; entry_lane < LANES; entry_lane = entry_lane + 1) begin
      if (rd_lane_reg == entry_lane[LANE_W-1:0]) rd_entry = rd_word[entry_lane*ENTRY_W+:ENTRY_W];
    end
  end

  assign rd_data_valid = rd_data_valid_reg;
  assign rd_round      = rd_entry[ENTRY_W-1:STAB_W];
  assign rd_stab       = rd_entry[STAB_W-1:0];
  assign bank_count    = slot_counts;
  assign bank_overflow = slot_overflows;

endmodule
