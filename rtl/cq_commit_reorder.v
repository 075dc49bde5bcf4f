// ============================================================================
// cq_commit_reorder.v : in-order release of engine results
// ============================================================================

module cq_commit_reorder #(
    parameter integer D           = 17,
    parameter integer NUM_ENGINES = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter integer MAX_DEFECTS = 1024,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer RING_SLOTS  = 8,

    // port widths, as in cq_defs.vh
    parameter integer NUM_QUBITS = D * D,
    parameter integer SEQ_W      = 16,
    parameter integer SEGIDX_W   = 16,
    parameter integer REASON_W   = 5
) (
    input clk,
    input rst_n,

    // engine results
    input  [           NUM_ENGINES-1:0] res_valid,
    output [           NUM_ENGINES-1:0] res_ready,
    input  [     NUM_ENGINES*SEQ_W-1:0] res_seq,
    input  [  NUM_ENGINES*SEGIDX_W-1:0] res_index,
    input  [           NUM_ENGINES-1:0] res_type,
    input  [           NUM_ENGINES-1:0] res_last,
    input  [NUM_ENGINES*NUM_QUBITS-1:0] res_frame,
    input  [           NUM_ENGINES-1:0] res_flip,
    input  [  NUM_ENGINES*REASON_W-1:0] res_reason,

    // head slot
    output                  head_valid,
    output [     SEQ_W-1:0] head_seq,
    output [  SEGIDX_W-1:0] head_index,
    output                  head_type,
    output                  head_last,
    output [NUM_QUBITS-1:0] head_frame,
    output                  head_flip,
    output [  REASON_W-1:0] head_reason,
    input                   head_commit
);

  // verilog_format: off
  localparam integer SLOT_W         = $clog2(RING_SLOTS);
  localparam integer SLOT_BITS      = (SLOT_W > 0) ? SLOT_W : 1;
  localparam integer FRAME_RAM_BITS = 4096;
  // verilog_format: on

  // ==========================================================================
  // Slot state
  // ==========================================================================

  reg  [ RING_SLOTS-1:0] slot_full_reg;
  reg  [   SEGIDX_W-1:0] slot_index_reg [0:RING_SLOTS-1];
  reg  [   REASON_W-1:0] slot_reason_reg[0:RING_SLOTS-1];
  reg  [ RING_SLOTS-1:0] slot_type_reg;
  reg  [ RING_SLOTS-1:0] slot_last_reg;
  reg  [ RING_SLOTS-1:0] slot_flip_reg;
  reg  [      SEQ_W-1:0] head_seq_reg;

  wire [      SEQ_W-1:0] head_seq_next;
  wire [ RING_SLOTS-1:0] slot_full_next;

  // ==========================================================================
  // Accept one result per cycle
  // ==========================================================================

  // A result waits while its slot is still full. The dispatcher never reuses
  // a slot before its commit, so this check only guards against a fault.
  reg  [NUM_ENGINES-1:0] candidate;
  reg  [NUM_ENGINES-1:0] grant;
  reg  [  SLOT_BITS-1:0] engine_slot;
  reg  [  SLOT_BITS-1:0] write_slot;
  reg  [ NUM_QUBITS-1:0] write_frame;
  reg  [   SEGIDX_W-1:0] write_index;
  reg  [   REASON_W-1:0] write_reason;
  reg                    write_type;
  reg                    write_last;
  reg                    write_flip;
  reg                    taken;
  wire                   write_en;

  // lowest engine first
  always @(*) begin : b_grant
    integer engine;

    taken        = 1'b0;
    write_slot   = {SLOT_BITS{1'b0}};
    write_frame  = {NUM_QUBITS{1'b0}};
    write_index  = {SEGIDX_W{1'b0}};
    write_reason = {REASON_W{1'b0}};
    write_type   = 1'b0;
    write_last   = 1'b0;
    write_flip   = 1'b0;
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
      engine_slot       = slot_of(res_seq[engine*SEQ_W+:SEQ_W]);
      candidate[engine] = res_valid[engine] & ~slot_full_reg[engine_slot];
      grant[engine]     = candidate[engine] & ~taken;
      taken             = taken | candidate[engine];
      if (grant[engine]) begin
        write_slot   = engine_slot;
        write_frame  = res_frame[engine*NUM_QUBITS+:NUM_QUBITS];
        write_index  = res_index[engine*SEGIDX_W+:SEGIDX_W];
        write_reason = res_reason[engine*REASON_W+:REASON_W];
        write_type   = res_type[engine];
        write_last   = res_last[engine];
        write_flip   = res_flip[engine];
      end
    end
  end

  assign write_en  = |grant;
  assign res_ready = grant;

  // ==========================================================================
  // Status fields
  // ==========================================================================

  genvar slot;

  generate
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : g_status
      always @(posedge clk) begin
        if (write_en && write_slot == slot) begin
          slot_index_reg[slot]  <= write_index;
          slot_reason_reg[slot] <= write_reason;
          slot_type_reg[slot]   <= write_type;
          slot_last_reg[slot]   <= write_last;
          slot_flip_reg[slot]   <= write_flip;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Head pointer and occupancy
  // ==========================================================================

  wire [SLOT_BITS-1:0] head_slot;
  wire                 head_ready;
  wire                 commit_en;

  assign head_slot     = slot_of(head_seq_reg);
  assign commit_en     = head_commit & head_ready;
  assign head_seq_next = commit_en ? head_seq_reg + 1'b1 : head_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      head_seq_reg <= head_seq_next;
    end
  end

  generate
    for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : g_full
      assign slot_full_next[slot] = (write_en && write_slot == slot)
          || (slot_full_reg[slot] && !(commit_en && head_slot == slot));

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_full_reg[slot] <= 1'b0;
        end else begin
          slot_full_reg[slot] <= slot_full_next[slot];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Frame storage
  // ==========================================================================

  generate
    if (RING_SLOTS * NUM_QUBITS < FRAME_RAM_BITS) begin : g_frame_flops
      reg [NUM_QUBITS-1:0] slot_frame_reg[0:RING_SLOTS-1];

      for (slot = 0; slot < RING_SLOTS; slot = slot + 1) begin : g_slot
        always @(posedge clk) begin
          if (write_en && write_slot == slot) begin
            slot_frame_reg[slot] <= write_frame;
          end
        end
      end

      assign head_frame = slot_frame_reg[head_slot];
      assign head_ready = slot_full_reg[head_slot];
    end else begin : g_frame_ram
      // The RAM read lags by a cycle, so the slot the head will point at
      // next is read whenever the head moves or that slot is written. A
      // write in the cycle of the read returns old data and forces a reread.
      wire [SLOT_BITS-1:0] next_head_slot;
      reg                  frame_stale_reg;
      wire                 frame_stale_next;
      wire                 write_next;
      wire                 frame_read;

      assign next_head_slot   = slot_of(head_seq_next);
      assign write_next       = write_en & (write_slot == next_head_slot);
      assign frame_read       = commit_en | write_next | frame_stale_reg;
      assign frame_stale_next = frame_read ? write_next : frame_stale_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          frame_stale_reg <= 1'b0;
        end else begin
          frame_stale_reg <= frame_stale_next;
        end
      end

      cq_ram_1r1w #(
          .WIDTH(NUM_QUBITS),
          .DEPTH(RING_SLOTS)
      ) u_frame_ram (
          .clk  (clk),
          .re   (frame_read),
          .raddr(next_head_slot[SLOT_W-1:0]),
          .rdata(head_frame),
          .we   (write_en),
          .waddr(write_slot[SLOT_W-1:0]),
          .wdata(write_frame)
      );

      assign head_ready = slot_full_reg[head_slot] & ~frame_stale_reg;
    end
  endgenerate

  // ==========================================================================
  // Head outputs
  // ==========================================================================

  assign head_valid  = head_ready;
  assign head_seq    = head_seq_reg;
  assign head_index  = slot_index_reg[head_slot];
  assign head_type   = slot_type_reg[head_slot];
  assign head_last   = slot_last_reg[head_slot];
  assign head_flip   = slot_flip_reg[head_slot];
  assign head_reason = slot_reason_reg[head_slot];

  // ==========================================================================
  // Slot of a sequence number
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  function [SLOT_BITS-1:0] slot_of;
    input [SEQ_W-1:0] seq;
    begin
      if (SLOT_W > 0) slot_of = seq[SLOT_BITS-1:0];
      else slot_of = {SLOT_BITS{1'b0}};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
