/* ==========================================================================
 * cq_bp_regs.h : BP+OSD register map and frame status word
 * ========================================================================== */

#ifndef CQ_BP_REGS_H
#define CQ_BP_REGS_H

/* --------------------------------------------------------------------------
 * Register offsets (bytes)
 * -------------------------------------------------------------------------- */
#define CQB_REG_ID                  0x000u
#define CQB_REG_PARAMS              0x004u
#define CQB_REG_LIMITS              0x008u
#define CQB_REG_CTRL                0x00Cu
#define CQB_REG_LLR                 0x010u
#define CQB_REG_ITER_LIMIT          0x014u
#define CQB_REG_SCALE               0x018u
#define CQB_REG_STATUS              0x01Cu
#define CQB_REG_ERRORS              0x020u
#define CQB_REG_IRQ_ENABLE          0x024u
#define CQB_REG_CNT_CLEAR           0x028u
#define CQB_REG_CNT_WINDOWS         0x02Cu
#define CQB_REG_CNT_CONVERGED       0x030u
#define CQB_REG_CNT_OSD_RUNS        0x034u
#define CQB_REG_CNT_OSD_INCONSIST   0x038u
#define CQB_REG_CNT_OSD_K_LIMIT     0x03Cu
#define CQB_REG_CNT_OSD_ROW_LIMIT   0x040u
#define CQB_REG_CNT_INVALID         0x044u
#define CQB_REG_CNT_ITERATIONS      0x048u
#define CQB_REG_CNT_ROUNDS          0x04Cu

/* --------------------------------------------------------------------------
 * Sizes of the two codes (code 0 [[144,12,12]], code 1 [[72,12,6]])
 * -------------------------------------------------------------------------- */
#define CQB_CHECKS(code)            ((code) == 0 ? 72u : 36u)
#define CQB_QUBITS(code)            (2u * CQB_CHECKS(code))
#define CQB_W_DEFAULT(code)         ((code) == 0 ? 12u : 6u)
#define CQB_C_DEFAULT(code)         ((code) == 0 ? 6u : 3u)
#define CQB_KMAX_DEFAULT(code)      ((code) == 0 ? 128u : 64u)
#define CQB_RMAX_DEFAULT(code)      ((code) == 0 ? 256u : 128u)
#define CQB_EMAX_DEFAULT(code)      (2u * CQB_KMAX_DEFAULT(code))
#define CQB_ITER_MAX(code)          ((code) == 0 ? 34u : 63u)
#define CQB_LOGICALS                12u

/* --------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define CQB_ID_RESET                0x43510300u
#define CQB_CTRL_RESET              0x00000003u
#define CQB_LLR_RESET               0x00001212u
#define CQB_ITER_LIMIT_RESET(code)  CQB_ITER_MAX(code)
#define CQB_SCALE_RESET             0x00000002u
#define CQB_STATUS_RESET            0x00000000u
#define CQB_ERRORS_RESET            0x00000000u
#define CQB_IRQ_ENABLE_RESET        0x00000000u
#define CQB_CNT_CLEAR_RESET         0x00000000u
#define CQB_CNT_RESET               0x00000000u

/* PARAMS and LIMITS of a build with the given parameters */
#define CQB_PARAMS_VALUE(m, w, c, check_type, code) \
  ((((unsigned)(m) & 0xFFu) << 0) |                 \
   (((unsigned)(w) & 0xFFu) << 8) |                 \
   (((unsigned)(c) & 0xFFu) << 16) |                \
   (((unsigned)(check_type) & 0x1u) << 24) |        \
   (((unsigned)(code) & 0x1u) << 25))

#define CQB_LIMITS_VALUE(k_max, r_max, e_max)     \
  ((((unsigned)(k_max) & 0x3FFu) << 0) |          \
   (((unsigned)(r_max) & 0x3FFu) << 10) |         \
   (((unsigned)(e_max) & 0x3FFu) << 20))

/* PARAMS and LIMITS of a build at its default sizes */
#define CQB_PARAMS_DEFAULT(code, check_type)                          \
  CQB_PARAMS_VALUE(CQB_CHECKS(code), CQB_W_DEFAULT(code),             \
                   CQB_C_DEFAULT(code), (check_type), (code))
#define CQB_LIMITS_DEFAULT(code)                                      \
  CQB_LIMITS_VALUE(CQB_KMAX_DEFAULT(code), CQB_RMAX_DEFAULT(code),    \
                   CQB_EMAX_DEFAULT(code))

/* --------------------------------------------------------------------------
 * PARAMS and LIMITS fields
 * -------------------------------------------------------------------------- */
#define CQB_PARAMS_M_SHIFT          0
#define CQB_PARAMS_M_MASK           0x000000FFu
#define CQB_PARAMS_W_SHIFT          8
#define CQB_PARAMS_W_MASK           0x0000FF00u
#define CQB_PARAMS_C_SHIFT          16
#define CQB_PARAMS_C_MASK           0x00FF0000u
#define CQB_PARAMS_CHECK_SHIFT      24
#define CQB_PARAMS_CHECK_MASK       0x01000000u
#define CQB_PARAMS_CODE_SHIFT       25
#define CQB_PARAMS_CODE_MASK        0x02000000u

#define CQB_LIMITS_K_SHIFT          0
#define CQB_LIMITS_K_MASK           0x000003FFu
#define CQB_LIMITS_R_SHIFT          10
#define CQB_LIMITS_R_MASK           0x000FFC00u
#define CQB_LIMITS_E_SHIFT          20
#define CQB_LIMITS_E_MASK           0x3FF00000u

/* --------------------------------------------------------------------------
 * CTRL fields
 * -------------------------------------------------------------------------- */
#define CQB_CTRL_ENABLE_SHIFT       0
#define CQB_CTRL_ENABLE_MASK        0x00000001u
#define CQB_CTRL_OSD_SHIFT          1
#define CQB_CTRL_OSD_MASK           0x00000002u

/* --------------------------------------------------------------------------
 * LLR fields (each 1 to 127, a write with either outside is refused)
 * -------------------------------------------------------------------------- */
#define CQB_LLR_DATA_SHIFT          0
#define CQB_LLR_DATA_MASK           0x000000FFu
#define CQB_LLR_MEAS_SHIFT          8
#define CQB_LLR_MEAS_MASK           0x0000FF00u
#define CQB_LLR_MIN                 1u
#define CQB_LLR_MAX                 127u

#define CQB_LLR_VALUE(data, meas)                                 \
  ((((unsigned)(data) << CQB_LLR_DATA_SHIFT) & CQB_LLR_DATA_MASK) | \
   (((unsigned)(meas) << CQB_LLR_MEAS_SHIFT) & CQB_LLR_MEAS_MASK))

/* --------------------------------------------------------------------------
 * ITER_LIMIT and SCALE fields
 * -------------------------------------------------------------------------- */
/* a write of v (bits 7:0) stores max(1, min(v, CQB_ITER_MAX)) */
#define CQB_ITER_LIMIT_MASK         0x0000003Fu
#define CQB_ITER_LIMIT_WRITE_MASK   0x000000FFu

/* scale k/8 with k = 8 - setting, a write above CQB_SCALE_MAX is refused */
#define CQB_SCALE_MASK              0x00000007u
#define CQB_SCALE_MAX               4u
#define CQB_SCALE_1                 0u
#define CQB_SCALE_7_8               1u
#define CQB_SCALE_3_4               2u
#define CQB_SCALE_5_8               3u
#define CQB_SCALE_1_2               4u

/* --------------------------------------------------------------------------
 * STATUS fields
 * -------------------------------------------------------------------------- */
#define CQB_STATUS_BUSY_SHIFT       0
#define CQB_STATUS_BUSY_MASK        0x00000001u
#define CQB_STATUS_OSD_SHIFT        1
#define CQB_STATUS_OSD_MASK         0x00000002u
#define CQB_STATUS_RING_SHIFT       8
#define CQB_STATUS_RING_MASK        0x00001F00u

/* --------------------------------------------------------------------------
 * ERRORS and IRQ_ENABLE fields (ERRORS is write one to clear)
 * -------------------------------------------------------------------------- */
#define CQB_ERR_PROTOCOL_SHIFT      0
#define CQB_ERR_PROTOCOL_MASK       0x00000001u
#define CQB_ERR_DECODE_SHIFT        1
#define CQB_ERR_DECODE_MASK         0x00000002u
#define CQB_ERR_ALL_MASK            0x00000003u

/* --------------------------------------------------------------------------
 * CNT_CLEAR fields (write only, reads as zero)
 * -------------------------------------------------------------------------- */
#define CQB_CNT_CLEAR_ALL_SHIFT     0
#define CQB_CNT_CLEAR_ALL_MASK      0x00000001u

/* --------------------------------------------------------------------------
 * Frame stream
 * -------------------------------------------------------------------------- */
#define CQB_FRAME_WORD_BITS         32u
#define CQB_FRAME_BEATS(code)       ((CQB_QUBITS(code) + 31u) / 32u)
#define CQB_FRAME_WORDS(code)       (CQB_FRAME_BEATS(code) + 1u)

/* --------------------------------------------------------------------------
 * Status word (last word of every segment, tlast high)
 * -------------------------------------------------------------------------- */
#define CQB_FRAME_FLIPS_SHIFT       0
#define CQB_FRAME_FLIPS_MASK        0x00000FFFu
#define CQB_FRAME_VALID_SHIFT       12
#define CQB_FRAME_VALID_MASK        0x00001000u
#define CQB_FRAME_LAST_SHIFT        13
#define CQB_FRAME_LAST_MASK         0x00002000u
#define CQB_FRAME_CONVERGED_SHIFT   14
#define CQB_FRAME_CONVERGED_MASK    0x00004000u
#define CQB_FRAME_OSD_RAN_SHIFT     15
#define CQB_FRAME_OSD_RAN_MASK      0x00008000u
#define CQB_FRAME_REASON_SHIFT      16
#define CQB_FRAME_REASON_MASK       0x001F0000u
#define CQB_FRAME_ITER_SHIFT        21
#define CQB_FRAME_ITER_MASK         0x07E00000u
#define CQB_FRAME_SEGMENT_SHIFT     27
#define CQB_FRAME_SEGMENT_MASK      0xF8000000u

/* invalid reasons, as bits of the reason field */
#define CQB_REASON_UNCONVERGED      0x01u
#define CQB_REASON_INCONSISTENT     0x02u
#define CQB_REASON_K_LIMIT          0x04u
#define CQB_REASON_ROW_LIMIT        0x08u
#define CQB_REASON_PROTOCOL         0x10u
#define CQB_REASON_DECODE_MASK      0x0Fu

#endif /* CQ_BP_REGS_H */
