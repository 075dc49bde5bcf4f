// ============================================================================
// cq_osd_scan.v : OSD variable scan in bin order
// ============================================================================

`include "cq_bp_defs.vh"

module cq_osd_scan #(
    parameter integer CODE = 0,
    parameter integer W    = `CQ_BP_W_DEFAULT(CODE)
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    // control
    input  wire                                       start,
    input  wire                                       halt,
    input  wire [                  `CQ_BP_RNW(W)-1:0] rounds,
    input  wire                                       final_window,
    output wire                                       drained,
    // posterior reads
    output wire                                       post_rd_en,
    output wire [                   `CQ_BP_RW(W)-1:0] post_rd_round,
    input  wire [      8*`CQ_BP_ROUND_VARS(CODE)-1:0] post_rd_data,
    // examined variables, ascending (bin, round, index)
    output wire                                       var_valid,
    output wire [                   `CQ_BP_RW(W)-1:0] var_round,
    output wire [$clog2(`CQ_BP_ROUND_VARS(CODE))-1:0] var_index
);

  // verilog_format: off
  localparam integer V     = `CQ_BP_ROUND_VARS(CODE);
  localparam integer N     = `CQ_BP_QUBITS(CODE);
  localparam integer RW    = `CQ_BP_RW(W);
  localparam integer RNW   = `CQ_BP_RNW(W);
  localparam integer JW    = $clog2(V);
  localparam integer BINS  = 16;
  localparam integer PAIRS = BINS * W;
  localparam integer SLOTS = 3;

  localparam integer LAST_ROUND = W - 1;
  localparam [RW-1:0] LAST_READ = LAST_ROUND[RW-1:0];

  localparam [1:0] PH_IDLE     = 2'd0;
  localparam [1:0] PH_PRESENCE = 2'd1;
  localparam [1:0] PH_SETTLE   = 2'd2;
  localparam [1:0] PH_SCAN     = 2'd3;
  // verilog_format: on

  // Bin of a posterior, one-hot
  function [BINS-1:0] bin_of;
    input [4:0] post_eighths;
    reg [5:0] coarse;
    begin
      coarse = {post_eighths[4], post_eighths} + 6'd8;
      bin_of = {BINS{1'b0}};
      if (coarse[5]) bin_of[0] = 1'b1;
      else if (coarse[4]) bin_of[15] = 1'b1;
      else bin_of[coarse[3:0]] = 1'b1;
    end
  endfunction

  // Lowest set bit, one-hot, by a log-depth prefix OR
  function [PAIRS-1:0] lowest_pair;
    input [PAIRS-1:0] mask;
    reg     [PAIRS-1:0] below;
    integer             span;
    begin
      below = {mask[PAIRS-2:0], 1'b0};
      for (span = 1; span < PAIRS; span = span * 2) below = below | (below << span);
      lowest_pair = mask & ~below;
    end
  endfunction

  function [V-1:0] lowest_var;
    input [V-1:0] mask;
    reg     [V-1:0] below;
    integer         span;
    begin
      below = {mask[V-2:0], 1'b0};
      for (span = 1; span < V; span = span * 2) below = below | (below << span);
      lowest_var = mask & ~below;
    end
  endfunction

  // More than one bit set, by a pairwise tree. It stands for a test of the
  // mask with its lowest bit removed, which synthesis built as a long chain.
  function many_vars;
    input [V-1:0] mask;
    reg     [V-1:0] any;
    reg     [V-1:0] many;
    integer         width;
    integer         pair;
    begin
      any  = mask;
      many = {V{1'b0}};
      for (width = V; width > 1; width = (width + 1) / 2) begin
        for (pair = 0; 2 * pair < width; pair = pair + 1) begin
          if (2 * pair + 1 < width) begin
            many[pair] = many[2*pair] | many[2*pair+1] | (any[2*pair] & any[2*pair+1]);
            any[pair]  = any[2*pair] | any[2*pair+1];
          end else begin
            many[pair] = many[2*pair];
            any[pair]  = any[2*pair];
          end
        end
      end
      many_vars = many[0];
    end
  endfunction

  // ==========================================================================
  // Control
  // ==========================================================================

  reg  [    1:0] phase_reg;
  reg  [ RW-1:0] read_round_reg;
  reg  [RNW-1:0] rounds_reg;
  reg            final_window_reg;

  wire           presence_read;
  wire           presence_last;

  assign presence_read = (phase_reg == PH_PRESENCE);
  assign presence_last = (read_round_reg == LAST_READ);

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      phase_reg <= PH_IDLE;
    end else begin
      case (phase_reg)
        PH_IDLE:     if (start) phase_reg <= PH_PRESENCE;
        PH_PRESENCE: if (presence_last) phase_reg <= PH_SETTLE;
        PH_SETTLE:   phase_reg <= PH_SCAN;
        default:     phase_reg <= phase_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      read_round_reg   <= {RW{1'b0}};
      rounds_reg       <= rounds;
      final_window_reg <= final_window;
    end else if (presence_read) begin
      read_round_reg <= read_round_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Posterior word
  // ==========================================================================
  // Every read returns one round. A presence read sets that round's bits of
  // the pair mask, a scan read gives the match mask of one (bin, round) pair.

  reg                data_presence_reg;
  reg                data_scan_reg;
  reg     [  RW-1:0] data_round_reg;
  reg     [BINS-1:0] data_bin_reg;

  wire               data_window;
  wire               data_meas_window;
  reg     [BINS-1:0] present;
  reg     [   V-1:0] match;
  reg     [BINS-1:0] hot;
  integer            j;

  wire    [ RNW-1:0] data_round_count;
  wire               data_last_round;

  assign data_round_count = {{(RNW - RW) {1'b0}}, data_round_reg};
  assign data_window = (data_round_count < rounds_reg);
  assign data_last_round = (data_round_count == rounds_reg - 1'b1);
  assign data_meas_window = data_window & ~(final_window_reg & data_last_round);

  always @* begin
    present = {BINS{1'b0}};
    match   = {V{1'b0}};
    for (j = 0; j < V; j = j + 1) begin
      hot      = bin_of(post_rd_data[8*j+3+:5]) & {BINS{j < N ? data_window : data_meas_window}};
      present  = present | hot;
      match[j] = |(hot & data_bin_reg);
    end
  end

  // ==========================================================================
  // Pair mask
  // ==========================================================================
  // Bit b*W + u stands for bin b of round u, so ascending bit order is the
  // (bin, round) order of the scan.

  reg     [PAIRS-1:0] pairs_reg;

  wire    [PAIRS-1:0] pair_pick;
  reg     [ BINS-1:0] pick_bin;
  reg     [   RW-1:0] pick_round;
  wire                room;
  wire                issue;
  integer             b;
  integer             u;

  wire    [    W-1:0] data_round_hot;

  assign data_round_hot = {{(W - 1) {1'b0}}, 1'b1} << data_round_reg;
  assign pair_pick      = lowest_pair(pairs_reg);

  always @* begin
    pick_bin   = {BINS{1'b0}};
    pick_round = {RW{1'b0}};
    for (b = 0; b < BINS; b = b + 1) begin
      for (u = 0; u < W; u = u + 1) begin
        if (pair_pick[b*W+u]) begin
          pick_bin[b] = 1'b1;
          pick_round  = pick_round | u[RW-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      pairs_reg <= {PAIRS{1'b0}};
    end else if (data_presence_reg) begin
      for (b = 0; b < BINS; b = b + 1) begin
        for (u = 0; u < W; u = u + 1) begin
          if (data_round_hot[u]) pairs_reg[b*W+u] <= present[b];
        end
      end
    end else if (issue) begin
      pairs_reg <= pairs_reg & ~pair_pick;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      data_presence_reg <= 1'b0;
      data_scan_reg     <= 1'b0;
    end else begin
      data_presence_reg <= presence_read;
      data_scan_reg     <= issue;
    end
    data_round_reg <= presence_read ? read_round_reg : pick_round;
    data_bin_reg   <= pick_bin;
  end

  assign post_rd_en    = presence_read | issue;
  assign post_rd_round = presence_read ? read_round_reg : pick_round;

  // ==========================================================================
  // Match slots
  // ==========================================================================
  // Slot 0 emits one variable per cycle. A read is issued only while the
  // slots and the read in flight leave room, and a match arriving at an
  // empty slot 0 is taken straight in.

  reg     [SLOTS-1:0] slot_valid_reg;
  reg     [    V-1:0] slot_mask_reg  [0:SLOTS-1];
  reg     [   RW-1:0] slot_round_reg [0:SLOTS-1];

  wire    [    V-1:0] var_pick;
  wire    [    V-1:0] var_rest;
  reg     [   JW-1:0] pick_index;
  wire                emit;
  wire                pop;
  reg     [SLOTS-1:0] kept_valid;
  reg     [    V-1:0] kept_mask      [0:SLOTS-1];
  reg     [   RW-1:0] kept_round     [0:SLOTS-1];
  integer             s;

  assign var_pick = lowest_var(slot_mask_reg[0]);
  assign var_rest = slot_mask_reg[0] & ~var_pick;
  assign emit     = slot_valid_reg[0];
  assign pop      = emit & ~many_vars(slot_mask_reg[0]);

  assign room     = ~slot_valid_reg[SLOTS-1] & ~(slot_valid_reg[SLOTS-2] & data_scan_reg);
  assign issue    = (phase_reg == PH_SCAN) & (|pairs_reg) & room;

  always @* begin
    pick_index = {JW{1'b0}};
    for (j = 0; j < V; j = j + 1) begin
      if (var_pick[j]) pick_index = pick_index | j[JW-1:0];
    end
  end

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (pop) begin
        kept_valid[s] = (s < SLOTS - 1) ? slot_valid_reg[(s+1)%SLOTS] : 1'b0;
        kept_mask[s]  = slot_mask_reg[(s+1)%SLOTS];
        kept_round[s] = slot_round_reg[(s+1)%SLOTS];
      end else begin
        kept_valid[s] = slot_valid_reg[s];
        kept_mask[s]  = (s == 0) ? var_rest : slot_mask_reg[s];
        kept_round[s] = slot_round_reg[s];
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (kept_valid[s]) begin
        slot_mask_reg[s]  <= kept_mask[s];
        slot_round_reg[s] <= kept_round[s];
      end else begin
        slot_mask_reg[s]  <= match;
        slot_round_reg[s] <= data_round_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      slot_valid_reg <= {SLOTS{1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_valid_reg[s] <= kept_valid[s] |
            (data_scan_reg & (s == 0 ? 1'b1 : kept_valid[(s+SLOTS-1)%SLOTS]));
      end
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  reg          var_valid_reg;
  reg [RW-1:0] var_round_reg;
  reg [JW-1:0] var_index_reg;

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      var_valid_reg <= 1'b0;
    end else begin
      var_valid_reg <= emit;
    end
    var_round_reg <= slot_round_reg[0];
    var_index_reg <= pick_index;
  end

  assign var_valid = var_valid_reg;
  assign var_round = var_round_reg;
  assign var_index = var_index_reg;
  assign drained   = (phase_reg == PH_SCAN) & ~|pairs_reg & ~data_scan_reg & ~slot_valid_reg[0] &
                     ~var_valid_reg;

endmodule
