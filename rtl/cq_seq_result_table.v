// ============================================================================
// cq_seq_result_table.v : latest readout result of every qubit
// ============================================================================

module cq_seq_result_table #(
    parameter integer D = 17
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    // accepted results, one lane per feedline slot
    input  wire [                                  7:0] wr_valid,
    input  wire [8 * $clog2(D * D + (D * D - 1)) - 1:0] wr_qid,
    input  wire [                                  7:0] wr_value,
    input  wire [                                  3:0] wr_rtag,
    // invalidation by a new round tag
    input  wire                                         clear_valid,
    input  wire [                                  3:0] clear_rtag,
    // condition reads
    input  wire [    $clog2(D * D + (D * D - 1)) - 1:0] core_rd_qid,
    output wire                                         core_rd_valid,
    output wire                                         core_rd_value,
    output wire [                                  3:0] core_rd_rtag,
    input  wire [    $clog2(D * D + (D * D - 1)) - 1:0] queue_rd_qid,
    output wire                                         queue_rd_valid,
    output wire                                         queue_rd_value,
    output wire [                                  3:0] queue_rd_rtag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = SEQ_FEED_SLOTS;

  // ==========================================================================
  // Lane decode
  // ==========================================================================
  // The collector only writes distinct qubits in one cycle, so at most one
  // lane selects an entry.

  reg [SEQ_QUBITS-1:0] write_mask;
  reg [SEQ_QUBITS-1:0] write_data;

  always @(*) begin : b_lanes
    integer lane;

    write_mask = {SEQ_QUBITS{1'b0}};
    write_data = {SEQ_QUBITS{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (wr_valid[lane]) begin
        write_mask[wr_qid[lane*SEQ_QID_W+:SEQ_QID_W]] = 1'b1;
        write_data[wr_qid[lane*SEQ_QID_W+:SEQ_QID_W]] = wr_value[lane];
      end
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  reg [           SEQ_QUBITS-1:0] entry_valid_reg;
  reg [           SEQ_QUBITS-1:0] entry_value_reg;
  reg [SEQ_QUBITS*SEQ_RTAG_W-1:0] entry_rtag_reg;

  genvar entry;

  generate
    for (entry = 0; entry < SEQ_QUBITS; entry = entry + 1) begin : g_entry
      wire stale;

      assign stale = clear_valid && entry_rtag_reg[entry*SEQ_RTAG_W+:SEQ_RTAG_W] == clear_rtag;

      // a write in the cycle of a clear carries a newer tag and wins
      always @(posedge clk) begin
        if (!rst_n) begin
          entry_valid_reg[entry]                       <= 1'b0;
          entry_value_reg[entry]                       <= 1'b0;
          entry_rtag_reg[entry*SEQ_RTAG_W+:SEQ_RTAG_W] <= {SEQ_RTAG_W{1'b0}};
        end else if (write_mask[entry]) begin
          entry_valid_reg[entry]                       <= 1'b1;
          entry_value_reg[entry]                       <= write_data[entry];
          entry_rtag_reg[entry*SEQ_RTAG_W+:SEQ_RTAG_W] <= wr_rtag;
        end else if (stale) begin
          entry_valid_reg[entry] <= 1'b0;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Read ports
  // ==========================================================================

  // The entries are padded to every QID, so a QID past the last qubit reads
  // as no result.
  localparam integer QID_SPAN = 1 << SEQ_QID_W;
  localparam integer PAD = QID_SPAN - SEQ_QUBITS;

  wire [           QID_SPAN-1:0] valid_span;
  wire [           QID_SPAN-1:0] value_span;
  wire [QID_SPAN*SEQ_RTAG_W-1:0] rtag_span;

  assign valid_span = {{PAD{1'b0}}, entry_valid_reg};
  assign value_span = {{PAD{1'b0}}, entry_value_reg};
  assign rtag_span  = {{(PAD * SEQ_RTAG_W) {1'b0}}, entry_rtag_reg};

  reg                  core_valid_reg;
  reg                  core_value_reg;
  reg [SEQ_RTAG_W-1:0] core_rtag_reg;
  reg                  queue_valid_reg;
  reg                  queue_value_reg;
  reg [SEQ_RTAG_W-1:0] queue_rtag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      core_valid_reg  <= 1'b0;
      core_value_reg  <= 1'b0;
      core_rtag_reg   <= {SEQ_RTAG_W{1'b0}};
      queue_valid_reg <= 1'b0;
      queue_value_reg <= 1'b0;
      queue_rtag_reg  <= {SEQ_RTAG_W{1'b0}};
    end else begin
      core_valid_reg  <= valid_span[core_rd_qid];
      core_value_reg  <= value_span[core_rd_qid];
      core_rtag_reg   <= rtag_span[core_rd_qid*SEQ_RTAG_W+:SEQ_RTAG_W];
      queue_valid_reg <= valid_span[queue_rd_qid];
      queue_value_reg <= value_span[queue_rd_qid];
      queue_rtag_reg  <= rtag_span[queue_rd_qid*SEQ_RTAG_W+:SEQ_RTAG_W];
    end
  end

  assign core_rd_valid  = core_valid_reg;
  assign core_rd_value  = core_value_reg;
  assign core_rd_rtag   = core_rtag_reg;
  assign queue_rd_valid = queue_valid_reg;
  assign queue_rd_value = queue_value_reg;
  assign queue_rd_rtag  = queue_rtag_reg;

endmodule
