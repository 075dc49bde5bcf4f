// ============================================================================
// cq_bp_check_lane.v : one min-sum check lane, three stages
// ============================================================================

`include "cq_bp_defs.vh"
`include "cq_bp_lane_defs.vh"

module cq_bp_check_lane (
    input  wire                                      clk,
    // stage 1: old posteriors and old state of one detector
    input  wire [`CQ_BP_POSITIONS*`CQ_BP_POST_W-1:0] post_old,
    input  wire [                `CQ_BP_STATE_W-1:0] state_old,
    input  wire                                      delta,
    input  wire [              `CQ_BP_POSITIONS-1:0] present,
    input  wire                                      first,
    input  wire [ `CQ_BP_POSITIONS*`CQ_BP_MAG_W-1:0] first_mag,
    input  wire [                               3:0] scale_k,
    // stage 4: new state and new messages
    output wire [                `CQ_BP_STATE_W-1:0] state_new,
    output wire [ `CQ_BP_POSITIONS*`CQ_BP_MSG_W-1:0] msg_new
);

  // verilog_format: off
  localparam integer POSITIONS = `CQ_BP_POSITIONS;
  localparam integer POST_W    = `CQ_BP_POST_W;
  localparam integer MAG_W     = `CQ_BP_MAG_W;
  localparam integer MSG_W     = `CQ_BP_MSG_W;
  localparam integer IDX_W     = `CQ_BP_IDX_W;
  localparam integer SUM_W     = POST_W + 2;
  localparam integer STATE_W   = `CQ_BP_STATE_W;
  localparam integer ST_SIGN   = `CQ_BP_ST_SIGN;
  localparam integer ST_MAG1   = `CQ_BP_ST_MAG1;
  localparam integer ST_MAG2   = `CQ_BP_ST_MAG2;
  localparam integer ST_IDX    = `CQ_BP_ST_IDX;
  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};
  // verilog_format: on

  // ==========================================================================
  // Message of one position
  // ==========================================================================
  // Magnitudes in the state are already scaled, so a message is a sign and a
  // choice between the two stored magnitudes.

  function [MSG_W-1:0] position_msg;
    input [IDX_W-1:0] position;
    input [STATE_W-1:0] state;
    input parity;
    reg [MAG_W-1:0] mag;
    reg [POSITIONS-1:0] signs;
    begin
      mag = (state[ST_IDX+:IDX_W] == position) ? state[ST_MAG2+:MAG_W] : state[ST_MAG1+:MAG_W];
      signs = state[ST_SIGN+:POSITIONS];
      position_msg = (parity ^ signs[position]) ? -{1'b0, mag} : {1'b0, mag};
    end
  endfunction

  // ==========================================================================
  // Stage 1: variable messages
  // ==========================================================================
  // Iteration 1 has positive channel LLRs and zero messages, so its
  // variable messages are the LLRs capped at 31. They are chosen after the
  // sums, which keeps the iteration flag off the RAM data path and the
  // unwritten RAM words out of the result.

  wire                       parity_old = delta ^ (^state_old[ST_SIGN+:POSITIONS]);
  wire [      POSITIONS-1:0] var_sign;
  wire [POSITIONS*MAG_W-1:0] var_mag;

  reg  [      POSITIONS-1:0] var_sign_reg;
  reg  [POSITIONS*MAG_W-1:0] var_mag_reg;
  reg                        var_delta_reg;

  genvar position;
  generate
    for (position = 0; position < POSITIONS; position = position + 1) begin : g_var
      localparam [IDX_W-1:0] POSITION = position;
      wire [MSG_W-1:0] msg_old = position_msg(POSITION, state_old, parity_old);
      wire [SUM_W-1:0] post_ext = {
        {(SUM_W - POST_W) {post_old[position*POST_W+POST_W-1]}}, post_old[position*POST_W+:POST_W]
      };
      wire [SUM_W-1:0] msg_ext = {{(SUM_W - MSG_W) {msg_old[MSG_W-1]}}, msg_old};
      wire [SUM_W-1:0] diff = post_ext - msg_ext;
      wire [SUM_W-1:0] diff_abs = diff[SUM_W-1] ? -diff : diff;
      wire saturate = |diff_abs[SUM_W-1:MAG_W];

      // absent positions enter as +31
      assign var_sign[position] = !first && present[position] && diff[SUM_W-1];
      assign var_mag[position*MAG_W+:MAG_W] = !present[position] ? MAG_MAX :
          first ? first_mag[position*MAG_W+:MAG_W] : saturate ? MAG_MAX : diff_abs[MAG_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    var_sign_reg  <= var_sign;
    var_mag_reg   <= var_mag;
    var_delta_reg <= delta;
  end

  // ==========================================================================
  // Stage 2: two smallest magnitudes
  // ==========================================================================
  // Pairs merge in a tree of three levels. The lower half wins a tie, so
  // the index is the lowest position holding the minimum.

  localparam integer NODE_W = 2 * MAG_W + IDX_W;

  function [NODE_W-1:0] merge;
    input [NODE_W-1:0] low;
    input [NODE_W-1:0] high;
    reg [MAG_W-1:0] low_min1;
    reg [MAG_W-1:0] low_min2;
    reg [MAG_W-1:0] high_min1;
    reg [MAG_W-1:0] high_min2;
    begin
      low_min1  = low[0+:MAG_W];
      low_min2  = low[MAG_W+:MAG_W];
      high_min1 = high[0+:MAG_W];
      high_min2 = high[MAG_W+:MAG_W];
      if (low_min1 <= high_min1) begin
        merge = {low[2*MAG_W+:IDX_W], (low_min2 <= high_min1) ? low_min2 : high_min1, low_min1};
      end else begin
        merge = {high[2*MAG_W+:IDX_W], (high_min2 <= low_min1) ? high_min2 : low_min1, high_min1};
      end
    end
  endfunction

  wire [4*NODE_W-1:0] level1;
  wire [2*NODE_W-1:0] level2;
  wire [  NODE_W-1:0] level3;

  genvar pair;
  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_level1
      localparam [IDX_W-1:0] LOW = 2 * pair;
      localparam [IDX_W-1:0] HIGH = 2 * pair + 1;
      assign level1[pair*NODE_W+:NODE_W] = merge(
          {
            LOW, MAG_MAX, var_mag_reg[LOW*MAG_W+:MAG_W]
          },
          {
            HIGH, MAG_MAX, var_mag_reg[HIGH*MAG_W+:MAG_W]
          }
      );
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin : g_level2
      assign level2[pair*NODE_W+:NODE_W] = merge(
          level1[(2*pair)*NODE_W+:NODE_W], level1[(2*pair+1)*NODE_W+:NODE_W]
      );
    end
  endgenerate

  assign level3 = merge(level2[0+:NODE_W], level2[NODE_W+:NODE_W]);

  reg [POSITIONS-1:0] min_sign_reg;
  reg [   NODE_W-1:0] min_node_reg;
  reg                 min_parity_reg;

  always @(posedge clk) begin
    min_sign_reg   <= var_sign_reg;
    min_node_reg   <= level3;
    min_parity_reg <= var_delta_reg ^ (^var_sign_reg);
  end

  // ==========================================================================
  // Stage 3: scaled magnitudes
  // ==========================================================================
  // k is at most 8, so k * 31 fits eight bits and the top bit of each
  // product is always zero.

  /* verilator lint_off UNUSEDSIGNAL */
  wire [  MAG_W+3:0] scaled1 = scale_k * min_node_reg[0+:MAG_W];
  wire [  MAG_W+3:0] scaled2 = scale_k * min_node_reg[MAG_W+:MAG_W];
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [STATE_W-1:0] state_reg;
  reg                parity_reg;

  always @(posedge clk) begin
    state_reg <= {min_node_reg[2*MAG_W+:IDX_W], scaled2[3+:MAG_W], scaled1[3+:MAG_W], min_sign_reg};
    parity_reg <= min_parity_reg;
  end

  // ==========================================================================
  // Stage 4: new messages
  // ==========================================================================

  assign state_new = state_reg;

  generate
    for (position = 0; position < POSITIONS; position = position + 1) begin : g_msg
      localparam [IDX_W-1:0] POSITION = position;
      assign msg_new[position*MSG_W+:MSG_W] = position_msg(POSITION, state_reg, parity_reg);
    end
  endgenerate

endmodule
