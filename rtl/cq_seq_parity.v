// ============================================================================
// cq_seq_parity.v : stabilizer and observable parities of data results
// ============================================================================

module cq_seq_parity #(
    parameter integer D          = 17,
    parameter integer CHECK_TYPE = 0
) (
    input  wire [    D * D-1:0] data,
    output wire [(D*D-1)/2-1:0] checks,
    output wire                 logical
);

  // cq_defs.vh sizes the decoder's defect and ring fields from these two.
  // Nothing here uses those fields, so the decoder's defaults stand in.
  /* verilator lint_off UNUSEDPARAM */
  localparam integer MAX_DEFECTS = 1024;
  localparam integer RING_SLOTS = 8;
  `include "cq_defs.vh"
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "cq_geometry.vh"

  // ==========================================================================
  // Stabilizer supports
  // ==========================================================================

  wire [4*NUM_STABS-1:0] support_bits;

  genvar gs;
  genvar gd;
  genvar gq;
  generate
    for (gs = 0; gs < NUM_STABS; gs = gs + 1) begin : g_stab
      for (gd = 0; gd < 4; gd = gd + 1) begin : g_dir
        localparam integer QUBIT = cq_edge_qubit(gs, gd);

        if (QUBIT >= 0) begin : g_edge
          assign support_bits[gs*4+gd] = data[QUBIT];
        end else begin : g_none
          assign support_bits[gs*4+gd] = 1'b0;
        end
      end

      assign checks[gs] = ^support_bits[gs*4+:4];
    end
  endgenerate

  // ==========================================================================
  // Observable
  // ==========================================================================

  wire [NUM_QUBITS-1:0] observable_bits;

  generate
    for (gq = 0; gq < NUM_QUBITS; gq = gq + 1) begin : g_qubit
      if (cq_qubit_observable(gq) != 0) begin : g_on
        assign observable_bits[gq] = data[gq];
      end else begin : g_off
        assign observable_bits[gq] = 1'b0;
      end
    end
  endgenerate

  assign logical = ^observable_bits;

endmodule
