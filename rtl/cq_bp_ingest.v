// ============================================================================
// cq_bp_ingest.v : BP+OSD detector ingest and syndrome ring
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bp_ingest #(
    parameter integer CODE = 0,
    parameter integer W    = `CQ_BP_W_DEFAULT(CODE),
    parameter integer C    = `CQ_BP_C_DEFAULT(CODE)
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // settings
    input  wire                           cfg_enable,
    // raw rounds
    input  wire                           s_syn_tvalid,
    output wire                           s_syn_tready,
    input  wire [`CQ_BP_CHECKS(CODE)-1:0] s_syn_tdata,
    input  wire                           s_syn_tuser,
    input  wire                           s_syn_tlast,
    // ring to window control
    output wire [  `CQ_BP_CNTW(W, C)-1:0] ring_count,
    output wire [                  W-1:0] ring_final,
    input  wire                           rd_en,
    input  wire [       `CQ_BP_RW(W)-1:0] rd_index,
    output wire [`CQ_BP_CHECKS(CODE)-1:0] rd_det,
    output wire                           rd_protocol,
    input  wire                           free_valid,
    input  wire [      `CQ_BP_RNW(W)-1:0] free_count,
    // events
    output wire                           ev_round,
    output wire                           ev_protocol
);

  // verilog_format: off
  localparam integer M      = `CQ_BP_CHECKS(CODE);
  localparam integer RING   = `CQ_BP_RING(W, C);
  localparam integer RW     = `CQ_BP_RW(W);
  localparam integer RNW    = `CQ_BP_RNW(W);
  localparam integer CNTW   = `CQ_BP_CNTW(W, C);
  localparam integer SLOT_W = $clog2(RING);
  localparam integer SUM_W  = SLOT_W + 1;
  localparam [SUM_W:0] RING_SUM = RING[SUM_W:0];
  // verilog_format: on

  // ==========================================================================
  // Slot arithmetic
  // ==========================================================================
  // RING is not a power of two, so a slot number past the end wraps by one
  // subtraction. Both operands are below RING.

  function [SLOT_W-1:0] slot_add;
    input [SLOT_W-1:0] base;
    input [SUM_W-1:0] offset;
    reg [SUM_W:0] sum;
    begin
      sum = {1'b0, base} + {1'b0, offset};
      if (sum >= RING_SUM) sum = sum - RING_SUM;
      slot_add = sum[SLOT_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  reg  [SLOT_W-1:0] head_reg;
  reg  [SLOT_W-1:0] tail_reg;
  reg  [  CNTW-1:0] count_reg;
  reg  [     M-1:0] prev_raw_reg;

  wire              full;
  wire              accept;
  wire              closing;
  wire              mismatch;
  wire [     M-1:0] detectors;

  assign full         = (count_reg == RING[CNTW-1:0]);
  assign s_syn_tready = rst_n & cfg_enable & ~full;
  assign accept       = s_syn_tvalid & s_syn_tready;
  assign closing      = s_syn_tuser | s_syn_tlast;
  assign mismatch     = s_syn_tuser ^ s_syn_tlast;
  assign detectors    = s_syn_tdata ^ prev_raw_reg;

  assign ev_round     = accept;
  assign ev_protocol  = accept & mismatch;

  // ==========================================================================
  // Ring slots
  // ==========================================================================

  reg [   M-1:0] slot_det_reg      [0:RING-1];
  reg [RING-1:0] slot_final_reg;
  reg [RING-1:0] slot_protocol_reg;

  always @(posedge clk) begin
    if (accept) begin
      slot_det_reg[tail_reg]      <= detectors;
      slot_final_reg[tail_reg]    <= closing;
      slot_protocol_reg[tail_reg] <= mismatch;
    end
  end

  // ==========================================================================
  // Pointers and occupancy
  // ==========================================================================
  // A round written and rounds freed in one cycle both count, so the count
  // moves by the difference.

  wire [CNTW-1:0] freed;

  assign freed = free_valid ? {{(CNTW - RNW) {1'b0}}, free_count} : {CNTW{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg     <= {SLOT_W{1'b0}};
      tail_reg     <= {SLOT_W{1'b0}};
      count_reg    <= {CNTW{1'b0}};
      prev_raw_reg <= {M{1'b0}};
    end else begin
      if (free_valid) head_reg <= slot_add(head_reg, {{(SUM_W - RNW) {1'b0}}, free_count});
      if (accept) begin
        tail_reg     <= slot_add(tail_reg, {{(SUM_W - 1) {1'b0}}, 1'b1});
        prev_raw_reg <= closing ? {M{1'b0}} : s_syn_tdata;
      end
      count_reg <= count_reg + {{(CNTW - 1) {1'b0}}, accept} - freed;
    end
  end

  assign ring_count = count_reg;

  // ==========================================================================
  // Reads
  // ==========================================================================
  // Slot numbers count from the oldest round not yet freed. A read with
  // rd_en low returns zero detectors. The selects are AND-OR trees over the
  // RING slots, because RING is not a power of two and an indexed read
  // could pass the end of the array.

  wire [SLOT_W-1:0] rd_slot;
  wire [SLOT_W-1:0] final_slot      [0:W-1];
  reg  [     M-1:0] rd_det_sel;
  reg               rd_protocol_sel;
  reg  [     W-1:0] final_sel;

  assign rd_slot = slot_add(head_reg, {{(SUM_W - RW) {1'b0}}, rd_index});

  genvar slot;

  generate
    for (slot = 0; slot < W; slot = slot + 1) begin : g_final_slot
      assign final_slot[slot] = slot_add(head_reg, slot[SUM_W-1:0]);
    end
  endgenerate

  integer ring_index;
  integer window_index;

  always @* begin
    rd_det_sel      = {M{1'b0}};
    rd_protocol_sel = 1'b0;
    final_sel       = {W{1'b0}};
    for (ring_index = 0; ring_index < RING; ring_index = ring_index + 1) begin
      if (rd_slot == ring_index[SLOT_W-1:0]) begin
        rd_det_sel      = rd_det_sel | slot_det_reg[ring_index];
        rd_protocol_sel = rd_protocol_sel | slot_protocol_reg[ring_index];
      end
      for (window_index = 0; window_index < W; window_index = window_index + 1) begin
        if (final_slot[window_index] == ring_index[SLOT_W-1:0]) begin
          final_sel[window_index] = final_sel[window_index] | slot_final_reg[ring_index];
        end
      end
    end
  end

  assign rd_det      = rd_en ? rd_det_sel : {M{1'b0}};
  assign rd_protocol = rd_en & rd_protocol_sel;

  generate
    for (slot = 0; slot < W; slot = slot + 1) begin : g_final
      assign ring_final[slot] = (count_reg > slot) & final_sel[slot];
    end
  endgenerate

endmodule
