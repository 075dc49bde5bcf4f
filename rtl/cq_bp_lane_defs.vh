// ============================================================================
// cq_bp_lane_defs.vh : check lane positions, messages and state word
// ============================================================================

`ifndef CQ_BP_LANE_DEFS_VH
`define CQ_BP_LANE_DEFS_VH

// verilog_format: off
`define CQ_BP_POSITIONS   8
`define CQ_BP_IDX_W       3
`define CQ_BP_MSG_W       (`CQ_BP_MAG_W + 1)

// State word: signs in bits 7..0, scaled min1 in 12..8, scaled min2 in
// 17..13 and the index of min1 in 20..18
`define CQ_BP_ST_SIGN     0
`define CQ_BP_ST_MAG1     `CQ_BP_POSITIONS
`define CQ_BP_ST_MAG2     (`CQ_BP_POSITIONS + `CQ_BP_MAG_W)
`define CQ_BP_ST_IDX      (`CQ_BP_POSITIONS + 2 * `CQ_BP_MAG_W)
`define CQ_BP_STATE_W     (`CQ_BP_POSITIONS + 2 * `CQ_BP_MAG_W + `CQ_BP_IDX_W)
// verilog_format: on

`endif
