// ============================================================================
// cq_bp_defs.vh : BP+OSD code sizes, defaults and widths
// ============================================================================
// Included at the top of a file, so that port widths can use it. CODE 0 is
// the [[144,12,12]] gross code and CODE 1 the [[72,12,6]] code.

`ifndef CQ_BP_DEFS_VH
`define CQ_BP_DEFS_VH

// ----------------------------------------------------------------------------
// Code sizes
// ----------------------------------------------------------------------------
`define CQ_BP_L(code)              ((code) == 0 ? 12 : 6)
`define CQ_BP_M_DIM(code)          6
`define CQ_BP_CHECKS(code)         (`CQ_BP_L(code) * `CQ_BP_M_DIM(code))
`define CQ_BP_QUBITS(code)         (2 * `CQ_BP_CHECKS(code))
`define CQ_BP_ROUND_VARS(code)     (3 * `CQ_BP_CHECKS(code))
`define CQ_BP_LOGICALS             12
`define CQ_BP_FRAME_WORDS(code)    ((`CQ_BP_QUBITS(code) + 31) / 32)

// ----------------------------------------------------------------------------
// Parameter defaults
// ----------------------------------------------------------------------------
`define CQ_BP_W_DEFAULT(code)      ((code) == 0 ? 12 : 6)
`define CQ_BP_C_DEFAULT(code)      ((code) == 0 ? 6 : 3)
`define CQ_BP_KMAX_DEFAULT(code)   ((code) == 0 ? 128 : 64)
`define CQ_BP_RMAX_DEFAULT(code)   ((code) == 0 ? 256 : 128)
`define CQ_BP_EMAX_DEFAULT(code)   (2 * `CQ_BP_KMAX_DEFAULT(code))

// ----------------------------------------------------------------------------
// Field widths
// ----------------------------------------------------------------------------
`define CQ_BP_RW(w)                $clog2(w)
`define CQ_BP_RNW(w)               $clog2((w) + 1)
`define CQ_BP_VW(code, w)          $clog2((w) * `CQ_BP_ROUND_VARS(code))
`define CQ_BP_DW(code, w)          $clog2((w) * `CQ_BP_CHECKS(code))
`define CQ_BP_KW(kmax)             $clog2(kmax)
`define CQ_BP_ROWW(rmax)           $clog2(rmax)
`define CQ_BP_CNTW(w, c)           $clog2((w) + 2 * (c) + 1)
`define CQ_BP_RING(w, c)           ((w) + 2 * (c))

`define CQ_BP_LLR_W                7
`define CQ_BP_POST_W               8
`define CQ_BP_MAG_W                5
`define CQ_BP_ITER_W               6
`define CQ_BP_SCALE_W              3
`define CQ_BP_REASON_W             5
`define CQ_BP_SEGMENT_W            5

// ----------------------------------------------------------------------------
// Cycle budget and iteration limit maximum
// ----------------------------------------------------------------------------
`define CQ_BP_BUDGET               1400
`define CQ_BP_ITER_PERIOD(w)       ((w) + 8)
`define CQ_BP_FIXED(code, w, kmax, emax) \
  (((w) + 4) + 1 + ((w) + (emax) + 16) + (2 * (kmax) + 8) + ((kmax) + 8) + \
   (`CQ_BP_FRAME_WORDS(code) + 9))
`define CQ_BP_ITER_FIT(code, w, kmax, emax) \
  ((`CQ_BP_BUDGET - `CQ_BP_FIXED(code, w, kmax, emax)) / `CQ_BP_ITER_PERIOD(w))
`define CQ_BP_ITER_MAX(code, w, kmax, emax) \
  (`CQ_BP_ITER_FIT(code, w, kmax, emax) > 63 ? 63 : `CQ_BP_ITER_FIT(code, w, kmax, emax))

`endif
