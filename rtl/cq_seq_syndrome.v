// ============================================================================
// cq_seq_syndrome.v : syndrome former, rounds and raw logicals
// ============================================================================

module cq_seq_syndrome #(
    parameter integer D = 17
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // entries from the collector
    input  wire                         form_valid,
    input  wire [                  1:0] form_kind,
    input  wire                         form_discarded,
    input  wire                         form_first,
    input  wire                         form_basis,
    input  wire                         form_mode,
    input  wire                         form_timing,
    input  wire                         form_incomplete,
    input  wire [                 15:0] form_exp,
    input  wire [            D * D-1:0] form_value,
    input  wire [            D * D-1:0] form_arrived,
    // rounds into the FIFOs
    output wire                         round_valid,
    output wire [(D * D - 1) / 2 + 1:0] round_x,
    output wire [(D * D - 1) / 2 + 1:0] round_z,
    output wire                         round_skip,
    output wire                         exp_closed,
    // raw logical to the tracker
    output wire                         raw_valid,
    output wire [                 15:0] raw_exp,
    output wire                         raw_logical,
    output wire                         raw_aborted,
    output wire                         raw_basis,
    output wire                         raw_timing,
    output wire                         raw_readout,
    output wire [                 15:0] raw_rounds,
    // counted events
    output wire                         ev_round,
    output wire                         ev_incomplete
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam BASIS_Z = 1'b0;
  localparam BASIS_X = 1'b1;
  // verilog_format: on

  // ==========================================================================
  // Entry decode
  // ==========================================================================

  wire write_syndrome;
  wire write_final;
  wire write_close;
  wire skip;
  wire keep;

  assign write_syndrome = form_valid & (form_kind == FORM_SYNDROME) & ~form_discarded;
  assign skip = form_valid & (form_kind == FORM_SYNDROME) & form_discarded;
  assign write_final = form_valid & (form_kind == FORM_FINAL) & ~form_discarded;
  assign write_close    = form_valid & ((form_kind == FORM_CLOSE)
      | ((form_kind == FORM_FINAL) & form_discarded));

  // the first entry of an experiment sees the state of a fresh experiment
  assign keep = ~form_first;

  // ==========================================================================
  // Experiment state
  // ==========================================================================

  reg  [   SEQ_STABS-1:0] outcome_x_reg;
  reg  [   SEQ_STABS-1:0] outcome_z_reg;
  reg  [   SEQ_STABS-1:0] result_x_reg;
  reg  [   SEQ_STABS-1:0] result_z_reg;
  reg  [   SEQ_STABS-1:0] reference_reg;
  reg                     reference_taken_reg;
  reg                     timing_reg;
  reg                     readout_reg;
  reg  [SEQ_ROUNDS_W-1:0] rounds_reg;

  wire [   SEQ_STABS-1:0] last_outcome_x;
  wire [   SEQ_STABS-1:0] last_outcome_z;
  wire [   SEQ_STABS-1:0] last_result_x;
  wire [   SEQ_STABS-1:0] last_result_z;
  wire                    reference_taken;
  wire [   SEQ_STABS-1:0] reference;
  wire                    timing_so_far;
  wire                    readout_so_far;
  wire [SEQ_ROUNDS_W-1:0] rounds_so_far;

  assign last_outcome_x  = outcome_x_reg & {SEQ_STABS{keep}};
  assign last_outcome_z  = outcome_z_reg & {SEQ_STABS{keep}};
  assign last_result_x   = result_x_reg & {SEQ_STABS{keep}};
  assign last_result_z   = result_z_reg & {SEQ_STABS{keep}};
  assign reference_taken = reference_taken_reg & keep;
  assign reference       = reference_reg & {SEQ_STABS{reference_taken}};
  assign timing_so_far   = timing_reg & keep;
  assign readout_so_far  = readout_reg & keep;
  assign rounds_so_far   = rounds_reg & {SEQ_ROUNDS_W{keep}};

  // ==========================================================================
  // Syndrome outcomes
  // ==========================================================================

  wire [SEQ_STABS-1:0] value_x;
  wire [SEQ_STABS-1:0] value_z;
  wire [SEQ_STABS-1:0] arrived_x;
  wire [SEQ_STABS-1:0] arrived_z;
  wire [SEQ_STABS-1:0] measured_x;
  wire [SEQ_STABS-1:0] measured_z;
  wire [SEQ_STABS-1:0] outcome_x;
  wire [SEQ_STABS-1:0] outcome_z;

  assign value_x    = form_value[0+:SEQ_STABS];
  assign value_z    = form_value[SEQ_STABS+:SEQ_STABS];
  assign arrived_x  = form_arrived[0+:SEQ_STABS];
  assign arrived_z  = form_arrived[SEQ_STABS+:SEQ_STABS];

  // no-reset mode measures the change of each ancilla
  assign measured_x = form_mode ? value_x ^ last_result_x : value_x;
  assign measured_z = form_mode ? value_z ^ last_result_z : value_z;

  // a missing result repeats the previous outcome
  assign outcome_x  = (measured_x & arrived_x) | (last_outcome_x & ~arrived_x);
  assign outcome_z  = (measured_z & arrived_z) | (last_outcome_z & ~arrived_z);

  // ==========================================================================
  // Syndrome words
  // ==========================================================================

  wire [SEQ_STABS-1:0] opposite_outcome;
  wire [SEQ_STABS-1:0] round_reference;
  wire [SEQ_STABS-1:0] syndrome_x;
  wire [SEQ_STABS-1:0] syndrome_z;
  wire [SEQ_STABS-1:0] last_word_x;
  wire [SEQ_STABS-1:0] last_word_z;

  assign opposite_outcome = (form_basis == BASIS_Z) ? outcome_x : outcome_z;
  assign round_reference = reference_taken ? reference : opposite_outcome;

  assign syndrome_x = (form_basis == BASIS_Z) ? outcome_x ^ round_reference : outcome_x;
  assign syndrome_z = (form_basis == BASIS_X) ? outcome_z ^ round_reference : outcome_z;

  assign last_word_x = (form_basis == BASIS_Z) ? last_outcome_x ^ reference : last_outcome_x;
  assign last_word_z = (form_basis == BASIS_X) ? last_outcome_z ^ reference : last_outcome_z;

  // ==========================================================================
  // Final round
  // ==========================================================================

  wire [ SEQ_DATA-1:0] data;
  wire [SEQ_STABS-1:0] checks_z;
  wire [SEQ_STABS-1:0] checks_x;
  wire                 logical_z;
  wire                 logical_x;
  wire [SEQ_STABS-1:0] final_x;
  wire [SEQ_STABS-1:0] final_z;
  wire                 final_logical;

  // missing data results read 0
  assign data = form_value & form_arrived;

  cq_seq_parity #(
      .D         (D),
      .CHECK_TYPE(0)
  ) u_parity_z (
      .data   (data),
      .checks (checks_z),
      .logical(logical_z)
  );

  cq_seq_parity #(
      .D         (D),
      .CHECK_TYPE(1)
  ) u_parity_x (
      .data   (data),
      .checks (checks_x),
      .logical(logical_x)
  );

  assign final_x       = (form_basis == BASIS_X) ? checks_x : last_word_x;
  assign final_z       = (form_basis == BASIS_Z) ? checks_z : last_word_z;
  assign final_logical = (form_basis == BASIS_X) ? logical_x : logical_z;

  // ==========================================================================
  // State update
  // ==========================================================================

  wire                    formed;
  wire                    closing;
  wire                    timing_next;
  wire                    readout_next;
  wire [SEQ_ROUNDS_W-1:0] rounds_next;

  assign formed       = write_syndrome | write_final;
  assign closing      = write_final | write_close;
  assign timing_next  = timing_so_far | form_timing;
  assign readout_next = readout_so_far | (formed & form_incomplete);
  assign rounds_next  = rounds_so_far + {{(SEQ_ROUNDS_W - 1) {1'b0}}, formed | write_close};

  always @(posedge clk) begin
    if (form_valid) begin
      outcome_x_reg <= write_syndrome ? outcome_x : last_outcome_x;
      outcome_z_reg <= write_syndrome ? outcome_z : last_outcome_z;
      result_x_reg  <= write_syndrome ? outcome_x ^ last_result_x : last_result_x;
      result_z_reg  <= write_syndrome ? outcome_z ^ last_result_z : last_result_z;
    end

    if (write_syndrome && !reference_taken) begin
      reference_reg <= opposite_outcome;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reference_taken_reg <= 1'b0;
      timing_reg          <= 1'b0;
      readout_reg         <= 1'b0;
      rounds_reg          <= {SEQ_ROUNDS_W{1'b0}};
    end else if (form_valid) begin
      reference_taken_reg <= reference_taken | write_syndrome;
      timing_reg          <= timing_next;
      readout_reg         <= readout_next;
      rounds_reg          <= rounds_next;
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  reg                     round_valid_reg;
  reg  [     ROUND_W-1:0] round_x_reg;
  reg  [     ROUND_W-1:0] round_z_reg;
  reg                     round_skip_reg;
  reg                     closing_reg;
  reg                     incomplete_reg;
  reg  [   SEQ_EXP_W-1:0] raw_exp_reg;
  reg                     raw_logical_reg;
  reg                     raw_aborted_reg;
  reg                     raw_basis_reg;
  reg                     raw_timing_reg;
  reg                     raw_readout_reg;
  reg  [SEQ_ROUNDS_W-1:0] raw_rounds_reg;

  wire [     ROUND_W-1:0] round_x_next;
  wire [     ROUND_W-1:0] round_z_next;

  assign round_x_next = write_syndrome ? {2'b00, syndrome_x}
      : write_final ? {2'b11, final_x} : {2'b11, last_word_x};
  assign round_z_next = write_syndrome ? {2'b00, syndrome_z}
      : write_final ? {2'b11, final_z} : {2'b11, last_word_z};

  always @(posedge clk) begin
    if (!rst_n) begin
      round_valid_reg <= 1'b0;
      round_skip_reg  <= 1'b0;
      closing_reg     <= 1'b0;
      incomplete_reg  <= 1'b0;
    end else begin
      round_valid_reg <= formed | write_close;
      round_skip_reg  <= skip;
      closing_reg     <= closing;
      incomplete_reg  <= formed & form_incomplete;
    end
  end

  always @(posedge clk) begin
    if (formed || write_close) begin
      round_x_reg <= round_x_next;
      round_z_reg <= round_z_next;
    end

    if (closing) begin
      raw_exp_reg     <= form_exp;
      raw_logical_reg <= write_final & final_logical;
      raw_aborted_reg <= write_close;
      raw_basis_reg   <= form_basis;
      raw_timing_reg  <= timing_next;
      raw_readout_reg <= readout_next;
      raw_rounds_reg  <= rounds_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign round_valid   = round_valid_reg;
  assign round_x       = round_x_reg;
  assign round_z       = round_z_reg;
  assign round_skip    = round_skip_reg;
  assign exp_closed    = closing_reg;

  assign raw_valid     = closing_reg;
  assign raw_exp       = raw_exp_reg;
  assign raw_logical   = raw_logical_reg;
  assign raw_aborted   = raw_aborted_reg;
  assign raw_basis     = raw_basis_reg;
  assign raw_timing    = raw_timing_reg;
  assign raw_readout   = raw_readout_reg;
  assign raw_rounds    = raw_rounds_reg;

  assign ev_round      = round_valid_reg;
  assign ev_incomplete = incomplete_reg;

endmodule
