/* ==========================================================================
 * cq_regs.h : Cunningham-QEC register map and frame status word
 * ========================================================================== */

#ifndef CQ_REGS_H
#define CQ_REGS_H

/* --------------------------------------------------------------------------
 * Register offsets (bytes)
 * -------------------------------------------------------------------------- */
#define CQ_REG_ID                 0x000u
#define CQ_REG_PARAMS             0x004u
#define CQ_REG_CTRL               0x008u
#define CQ_REG_WEIGHTS            0x00Cu
#define CQ_REG_STATUS             0x010u
#define CQ_REG_ERRORS             0x014u
#define CQ_REG_IRQ_ENABLE         0x018u
#define CQ_REG_CNT_CLEAR          0x01Cu
#define CQ_REG_CNT_SEGMENTS       0x020u
#define CQ_REG_CNT_INVALID        0x024u
#define CQ_REG_CNT_OVERFLOW       0x028u
#define CQ_REG_CNT_STALL          0x02Cu
#define CQ_REG_PEAK_WAITING       0x030u

/* --------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define CQ_ID_RESET               0x43510100u
#define CQ_CTRL_RESET             0x00000001u
#define CQ_WEIGHTS_RESET          0x00000202u
#define CQ_STATUS_RESET           0x00000000u
#define CQ_ERRORS_RESET           0x00000000u
#define CQ_IRQ_ENABLE_RESET       0x00000000u
#define CQ_CNT_RESET              0x00000000u
#define CQ_PEAK_WAITING_RESET     0x00000000u

/* PARAMS of a build with the given parameters */
#define CQ_PARAMS_VALUE(d, engines, ring_slots, max_defects, check_type) \
  ((((unsigned)(d) & 0xFFu) << 0) |                                      \
   (((unsigned)(engines) & 0xFu) << 8) |                                 \
   (((unsigned)(ring_slots) & 0xFu) << 12) |                             \
   (((unsigned)(max_defects) & 0x7FFu) << 16) |                          \
   (((unsigned)(check_type) & 0x1u) << 28))

/* PARAMS of the product build (D 17, 4 engines, 8 slots, 1024 defects) */
#define CQ_PARAMS_RESET           CQ_PARAMS_VALUE(17, 4, 8, 1024, 0)

/* --------------------------------------------------------------------------
 * PARAMS fields
 * -------------------------------------------------------------------------- */
#define CQ_PARAMS_D_SHIFT         0
#define CQ_PARAMS_D_MASK          0x000000FFu
#define CQ_PARAMS_ENGINES_SHIFT   8
#define CQ_PARAMS_ENGINES_MASK    0x00000F00u
#define CQ_PARAMS_RING_SHIFT      12
#define CQ_PARAMS_RING_MASK       0x0000F000u
#define CQ_PARAMS_DEFECTS_SHIFT   16
#define CQ_PARAMS_DEFECTS_MASK    0x07FF0000u
#define CQ_PARAMS_CHECK_SHIFT     28
#define CQ_PARAMS_CHECK_MASK      0x10000000u

/* --------------------------------------------------------------------------
 * CTRL fields
 * -------------------------------------------------------------------------- */
#define CQ_CTRL_ENABLE_SHIFT      0
#define CQ_CTRL_ENABLE_MASK       0x00000001u

/* --------------------------------------------------------------------------
 * WEIGHTS fields (each weight 1 to 4)
 * -------------------------------------------------------------------------- */
#define CQ_WEIGHTS_WS_SHIFT       0
#define CQ_WEIGHTS_WS_MASK        0x00000007u
#define CQ_WEIGHTS_WT_SHIFT       8
#define CQ_WEIGHTS_WT_MASK        0x00000700u
#define CQ_WEIGHT_MIN             1u
#define CQ_WEIGHT_MAX             4u

#define CQ_WEIGHTS_VALUE(ws, wt)                                   \
  ((((unsigned)(ws) << CQ_WEIGHTS_WS_SHIFT) & CQ_WEIGHTS_WS_MASK) | \
   (((unsigned)(wt) << CQ_WEIGHTS_WT_SHIFT) & CQ_WEIGHTS_WT_MASK))

/* --------------------------------------------------------------------------
 * STATUS fields
 * -------------------------------------------------------------------------- */
#define CQ_STATUS_BUSY_SHIFT      0
#define CQ_STATUS_BUSY_MASK       0x00000001u
#define CQ_STATUS_ENGINES_SHIFT   4
#define CQ_STATUS_ENGINES_MASK    0x000000F0u
#define CQ_STATUS_RING_SHIFT      8
#define CQ_STATUS_RING_MASK       0x00000F00u
#define CQ_STATUS_WAITING_SHIFT   12
#define CQ_STATUS_WAITING_MASK    0x0000F000u

/* --------------------------------------------------------------------------
 * ERRORS and IRQ_ENABLE fields (ERRORS is write one to clear)
 * -------------------------------------------------------------------------- */
#define CQ_ERR_OVERFLOW_SHIFT     0
#define CQ_ERR_OVERFLOW_MASK      0x00000001u
#define CQ_ERR_BANK_SHIFT         1
#define CQ_ERR_BANK_MASK          0x00000002u
#define CQ_ERR_PROTOCOL_SHIFT     2
#define CQ_ERR_PROTOCOL_MASK      0x00000004u
#define CQ_ERR_INTERNAL_SHIFT     3
#define CQ_ERR_INTERNAL_MASK      0x00000008u
#define CQ_ERR_ALL_MASK           0x0000000Fu

/* --------------------------------------------------------------------------
 * CNT_CLEAR fields
 * -------------------------------------------------------------------------- */
#define CQ_CNT_CLEAR_ALL_SHIFT    0
#define CQ_CNT_CLEAR_ALL_MASK     0x00000001u

/* --------------------------------------------------------------------------
 * PEAK_WAITING fields
 * -------------------------------------------------------------------------- */
#define CQ_PEAK_WAITING_SHIFT     0
#define CQ_PEAK_WAITING_MASK      0x0000000Fu

/* --------------------------------------------------------------------------
 * Frame stream
 * -------------------------------------------------------------------------- */
#define CQ_FRAME_WORD_BITS        32u
#define CQ_NUM_QUBITS(d)          ((unsigned)(d) * (unsigned)(d))
#define CQ_NUM_STABS(d)           (((unsigned)(d) * (unsigned)(d) - 1u) / 2u)
#define CQ_FRAME_BEATS(d)         ((CQ_NUM_QUBITS(d) + 31u) / 32u)
#define CQ_FRAME_WORDS(d)         (CQ_FRAME_BEATS(d) + 1u)

/* --------------------------------------------------------------------------
 * Status word (last word of every segment, tlast high)
 * -------------------------------------------------------------------------- */
#define CQ_FRAME_INDEX_SHIFT      0
#define CQ_FRAME_INDEX_MASK       0x0000FFFFu
#define CQ_FRAME_FLIP_SHIFT       16
#define CQ_FRAME_FLIP_MASK        0x00010000u
#define CQ_FRAME_VALID_SHIFT      17
#define CQ_FRAME_VALID_MASK       0x00020000u
#define CQ_FRAME_LAST_SHIFT       18
#define CQ_FRAME_LAST_MASK        0x00040000u
#define CQ_FRAME_SEAM_SHIFT       19
#define CQ_FRAME_SEAM_MASK        0x00080000u
#define CQ_FRAME_REASON_SHIFT     20
#define CQ_FRAME_REASON_MASK      0x01F00000u
#define CQ_FRAME_ZERO_MASK        0xFE000000u

/* invalid reasons, as bits of the reason field */
#define CQ_REASON_OVERFLOW        0x01u
#define CQ_REASON_BANK            0x02u
#define CQ_REASON_PROTOCOL        0x04u
#define CQ_REASON_INTERNAL        0x08u
#define CQ_REASON_NEIGHBOUR       0x10u

#endif /* CQ_REGS_H */
