// ============================================================================
// cq_formal_table_stub.sv : latest-result table left open for proofs
// ============================================================================

// The slot proofs do not read the table, so its read data is left undriven
// and becomes free in the proof.
module cq_seq_result_table #(
    parameter integer D = 17
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire [                                  7:0] wr_valid,
    input  wire [8 * $clog2(D * D + (D * D - 1)) - 1:0] wr_qid,
    input  wire [                                  7:0] wr_value,
    input  wire [                                  3:0] wr_rtag,
    input  wire                                         clear_valid,
    input  wire [                                  3:0] clear_rtag,
    input  wire [    $clog2(D * D + (D * D - 1)) - 1:0] core_rd_qid,
    output wire                                         core_rd_valid,
    output wire                                         core_rd_value,
    output wire [                                  3:0] core_rd_rtag,
    input  wire [    $clog2(D * D + (D * D - 1)) - 1:0] queue_rd_qid,
    output wire                                         queue_rd_valid,
    output wire                                         queue_rd_value,
    output wire [                                  3:0] queue_rd_rtag
);

endmodule
