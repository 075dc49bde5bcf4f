// ============================================================================
// cq_defect_store.v : per-slot defect banks with counts
// ============================================================================

module cq_defect_store #(
    parameter integer D           = 17,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    open_valid,
    open_slot,
    wr_valid,
    wr_slot,
    wr_round,
    wr_stab,
    rd_valid,
    rd_slot,
    rd_addr,
    rd_data_valid,
    rd_round,
    rd_stab,
    bank_count,
    bank_overflow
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
  // Ports
  // ==========================================================================

  input clk;
  input rst_n;

  // open and write from ingest
  input open_valid;
  input [SLOT_W-1:0] open_slot;
  input wr_valid;
  input [SLOT_W-1:0] wr_slot;
  input [SROUND_W-1:0] wr_round;
  input [STAB_W-1:0] wr_stab;

  // read port
  input rd_valid;
  input [SLOT_W-1:0] rd_slot;
  input [DEFECT_W-1:0] rd_addr;
  output rd_data_valid;
  output [SROUND_W-1:0] rd_round;
  output [STAB_W-1:0] rd_stab;

  // bank state
  output [RING_SLOTS*DCOUNT_W-1:0] bank_count;
  output [RING_SLOTS-1:0] bank_overflow;

  // ==========================================================================
  // Write admission
  // ==========================================================================
  // An open in the same cycle as a write to the same bank counts as coming
  // first, so the write lands at entry 0.

  wire [RING_SLOTS*DCOUNT_W-1:0] count_q;
  wire [         RING_SLOTS-1:0] overflow_q;

  wire [           DCOUNT_W-1:0] wr_count_held;
  wire [           DCOUNT_W-1:0] wr_count;
  wire                           wr_room;
  wire                           wr_accept;

  assign wr_count_held = count_q[wr_slot*DCOUNT_W+:DCOUNT_W];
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
  wire [RING_SLOTS*STAGE_W-1:0] stage_q;
  reg [STAGE_W-1:0] wr_stage;
  reg [WORD_W-1:0] wr_word;

  assign wr_lane  = wr_count[LANE_W-1:0];
  assign wr_entry = {wr_round, wr_stab};

  integer stage_bank;
  integer lane;

  always @(*) begin
    wr_stage = {STAGE_W{1'b0}};
    for (stage_bank = 0; stage_bank < RING_SLOTS; stage_bank = stage_bank + 1) begin
      if (wr_slot == stage_bank[SLOT_W-1:0]) wr_stage = stage_q[stage_bank*STAGE_W+:STAGE_W];
    end
  end

  always @(*) begin
    wr_word = {WORD_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (wr_lane == lane[LANE_W-1:0]) wr_word[lane*ENTRY_W+:ENTRY_W] = wr_entry;
      else if (lane < LANES - 1 && wr_lane > lane[LANE_W-1:0])
        wr_word[lane*ENTRY_W+:ENTRY_W] = wr_stage[lane*ENTRY_W+:ENTRY_W];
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
      reg  [DCOUNT_W-1:0] count;
      reg                 overflow;

      always @(posedge clk) begin
        if (!rst_n) begin
          count    <= {DCOUNT_W{1'b0}};
          overflow <= 1'b0;
        end else begin
          if (open_hit) begin
            count    <= {DCOUNT_W{1'b0}};
            overflow <= 1'b0;
          end
          if (wr_hit) begin
            if (wr_room) count <= wr_count + 1'b1;
            else overflow <= 1'b1;
          end
        end
      end

      assign count_q[slot*DCOUNT_W+:DCOUNT_W] = count;
      assign overflow_q[slot] = overflow;

      // staged lanes of the open word
      reg [STAGE_W-1:0] stage;

      always @(posedge clk) begin
        if (wr_hit && wr_room && ~&wr_lane) begin
          stage[wr_lane*ENTRY_W+:ENTRY_W] <= wr_entry;
        end
      end

      assign stage_q[slot*STAGE_W+:STAGE_W] = stage;
    end
  endgenerate

  // ==========================================================================
  // Banks
  // ==========================================================================

  wire [RING_SLOTS*WORD_W-1:0] bank_rdata;

  generate
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : g_bank
      cq_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(WORDS)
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

  reg               rd_data_valid_q;
  reg [ SLOT_W-1:0] rd_slot_q;
  reg [ LANE_W-1:0] rd_lane_q;
  reg [ WORD_W-1:0] rd_word;
  reg [ENTRY_W-1:0] rd_entry;

  always @(posedge clk) begin
    if (!rst_n) rd_data_valid_q <= 1'b0;
    else rd_data_valid_q <= rd_valid;
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      rd_slot_q <= rd_slot;
      rd_lane_q <= rd_addr[LANE_W-1:0];
    end
  end

  wire [RING_SLOTS-1:0] rd_pick;

  generate
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : g_pick
      assign rd_pick[slot] = (rd_slot_q == slot);
    end
  endgenerate

  integer bank;

  always @(*) begin
    rd_word = {WORD_W{1'b0}};
    for (bank = 0; bank < RING_SLOTS; bank = bank + 1) begin
      rd_word = rd_word | (bank_rdata[bank*WORD_W+:WORD_W] & {WORD_W{rd_pick[bank]}});
    end
  end

  always @(*) begin
    rd_entry = {ENTRY_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (rd_lane_q == lane[LANE_W-1:0]) rd_entry = rd_word[lane*ENTRY_W+:ENTRY_W];
    end
  end

  assign rd_data_valid = rd_data_valid_q;
  assign rd_round      = rd_entry[ENTRY_W-1:STAB_W];
  assign rd_stab       = rd_entry[STAB_W-1:0];
  assign bank_count    = count_q;
  assign bank_overflow = overflow_q;

endmodule
