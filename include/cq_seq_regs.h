/* ==========================================================================
 * cq_seq_regs.h : sequencer registers, instructions and stream words
 * ========================================================================== */

#ifndef CQ_SEQ_REGS_H
#define CQ_SEQ_REGS_H

/* --------------------------------------------------------------------------
 * Register offsets (bytes)
 * -------------------------------------------------------------------------- */
#define CQS_REG_ID                0x000u
#define CQS_REG_PARAMS            0x004u
#define CQS_REG_CTRL              0x008u
#define CQS_REG_STATUS            0x00Cu
#define CQS_REG_ERRORS            0x010u
#define CQS_REG_IRQ_ENABLE        0x014u
#define CQS_REG_START_PC          0x018u
#define CQS_REG_ROUND_TIMEOUT     0x01Cu
#define CQS_REG_PC                0x020u
#define CQS_REG_EXPERIMENTS       0x024u
#define CQS_REG_PROG_ERROR        0x028u
#define CQS_REG_TIME_LO           0x02Cu
#define CQS_REG_TIME_HI           0x030u
#define CQS_REG_CNT_CLEAR         0x034u
#define CQS_REG_CNT_COMMANDS      0x040u
#define CQS_REG_CNT_LATE          0x044u
#define CQS_REG_CNT_FEEDBACK      0x048u
#define CQS_REG_CNT_COND_FALSE    0x04Cu
#define CQS_REG_CNT_SLIP          0x050u
#define CQS_REG_CNT_UNEXPECTED    0x054u
#define CQS_REG_CNT_DUPLICATE     0x058u
#define CQS_REG_CNT_INCOMPLETE    0x05Cu
#define CQS_REG_CNT_ROUNDS        0x060u
#define CQS_REG_CNT_RESULTS       0x064u
#define CQS_REG_CNT_ORDER         0x068u
#define CQS_REG_CNT_INVALID       0x06Cu
#define CQS_REG_PEAK_FIFO         0x070u
#define CQS_REG_CNT_OVERRUN       0x074u
#define CQS_REG_PROG_ADDR         0x080u
#define CQS_REG_PROG_WDATA_LO     0x084u
#define CQS_REG_PROG_WDATA_HI     0x088u
#define CQS_REG_PROG_RDATA_LO     0x08Cu
#define CQS_REG_PROG_RDATA_HI     0x090u
#define CQS_REG_MAP_ADDR          0x0A0u
#define CQS_REG_MAP_WDATA0        0x0A4u
#define CQS_REG_MAP_WDATA1        0x0A8u
#define CQS_REG_MAP_WDATA2        0x0ACu
#define CQS_REG_MAP_RDATA0        0x0B0u
#define CQS_REG_MAP_RDATA1        0x0B4u
#define CQS_REG_MAP_RDATA2        0x0B8u
#define CQS_REG_SNAP_Z            0x100u
#define CQS_REG_SNAP_Z_EXP        0x128u
#define CQS_REG_SNAP_X            0x140u
#define CQS_REG_SNAP_X_EXP        0x168u
#define CQS_SNAP_WORDS            10u

/* --------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define CQS_ID_RESET              0x43530100u
#define CQS_ROUND_TIMEOUT_RESET   1000u

#define CQS_PARAMS_VALUE(d, feedlines, slots, fifo_depth)   \
  ((((unsigned)(d) & 0xFFu) << 0) |                         \
   (((unsigned)(feedlines) & 0x7Fu) << 8) |                 \
   (((unsigned)(slots) & 0xFu) << 16) |                     \
   (((unsigned)(fifo_depth) & 0xFFu) << 20))

#define CQS_PARAMS_RESET          CQS_PARAMS_VALUE(17, 80, 4, 64)

/* --------------------------------------------------------------------------
 * Sizes at distance d (3, 5 or 17)
 * -------------------------------------------------------------------------- */
#define CQS_DATA_QUBITS(d)        ((unsigned)(d) * (unsigned)(d))
#define CQS_STABILIZERS(d)        (((unsigned)(d) * (unsigned)(d) - 1u) / 2u)
#define CQS_QUBITS(d)             (2u * (unsigned)(d) * (unsigned)(d) - 1u)
#define CQS_FRAME_WORDS(d)        (((unsigned)(d) * (unsigned)(d) + 31u) / 32u)
#define CQS_QID_BITS(d)           ((d) == 3 ? 5u : (d) == 5 ? 6u : 10u)
#define CQS_MAP_INDEX_BITS(d)     ((d) == 3 ? 4u : (d) == 5 ? 5u : 9u)

/* --------------------------------------------------------------------------
 * CTRL, STATUS and PROG_ERROR fields
 * -------------------------------------------------------------------------- */
#define CQS_CTRL_RUN_MASK         0x00000001u
#define CQS_CTRL_ABORT_MASK       0x00000002u

#define CQS_STATUS_RUNNING_MASK   0x00000001u
#define CQS_STATUS_BUSY_MASK      0x00000002u
#define CQS_STATUS_OPEN_MASK      0x00000004u
#define CQS_STATUS_ERROR_MASK     0x00000008u
#define CQS_STATUS_QUEUE_SHIFT    8
#define CQS_STATUS_FIFO_X_SHIFT   16
#define CQS_STATUS_FIFO_Z_SHIFT   24
#define CQS_STATUS_COUNT_MASK     0x7Fu

#define CQS_PROG_ERROR_PC_MASK    0x000003FFu
#define CQS_PROG_ERROR_CAUSE_SHIFT 12
#define CQS_PROG_ERROR_CAUSE_MASK 0x00003000u
#define CQS_PERR_ILLEGAL          1u
#define CQS_PERR_LOOP             2u
#define CQS_PERR_NO_FINAL         3u

#define CQS_PEAK_FIFO_X_MASK      0x0000007Fu
#define CQS_PEAK_FIFO_Z_SHIFT     8

/* --------------------------------------------------------------------------
 * ERRORS and IRQ_ENABLE bits (ERRORS is write one to clear)
 * -------------------------------------------------------------------------- */
#define CQS_ERR_LATE              0x001u
#define CQS_ERR_FEEDBACK          0x002u
#define CQS_ERR_SLIP              0x004u
#define CQS_ERR_UNEXPECTED        0x008u
#define CQS_ERR_DUPLICATE         0x010u
#define CQS_ERR_INCOMPLETE        0x020u
#define CQS_ERR_ORDER             0x040u
#define CQS_ERR_INVALID           0x080u
#define CQS_ERR_PROGRAM           0x100u
#define CQS_ERR_PROGRAM_IRQ       0x200u
#define CQS_ERR_OVERRUN           0x400u
#define CQS_ERR_ALL_MASK          0x7FFu

/* --------------------------------------------------------------------------
 * Instruction word
 * -------------------------------------------------------------------------- */
#define CQS_OP_NOP                0u
#define CQS_OP_START              1u
#define CQS_OP_PLAY               2u
#define CQS_OP_CPLAY              3u
#define CQS_OP_MEAS               4u
#define CQS_OP_WAIT               5u
#define CQS_OP_RETIME             6u
#define CQS_OP_LOOP               7u
#define CQS_OP_ENDLOOP            8u
#define CQS_OP_BRANCH             9u
#define CQS_OP_END                10u
#define CQS_OP_IRQ                11u
#define CQS_OP_HALT               12u

#define CQS_INSN_OP_SHIFT         60
#define CQS_INSN_OFFSET_SHIFT     44
#define CQS_INSN_TARGET_SHIFT     34
#define CQS_INSN_WAVE_SHIFT       26
#define CQS_INSN_PARAM_SHIFT      18
#define CQS_INSN_SEGMENTS_SHIFT   18
#define CQS_INSN_QUBIT_SHIFT      8
#define CQS_INSN_BACKREF_SHIFT    4
#define CQS_INSN_POLARITY_SHIFT   3
#define CQS_INSN_MODE_SHIFT       1
#define CQS_INSN_BASIS_SHIFT      0
#define CQS_INSN_FINAL_SHIFT      0
#define CQS_INSN_COND_SHIFT       58
#define CQS_INSN_TYPE_SHIFT       57

#define CQS_COND_ALWAYS           0u
#define CQS_COND_BIT              1u
#define CQS_COND_LOGICAL          2u

/* qubit identifiers of conditions at distance d */
#define CQS_QID_DATA(d, q)        ((unsigned)(q))
#define CQS_QID_X(d, s)           ((unsigned)(d) * (unsigned)(d) + (unsigned)(s))
#define CQS_QID_Z(d, s)           ((unsigned)(d) * (unsigned)(d) + \
                                   ((unsigned)(d) * (unsigned)(d) - 1u) / 2u + (unsigned)(s))

/* --------------------------------------------------------------------------
 * Command word on m_cmd
 * -------------------------------------------------------------------------- */
#define CQS_CMD_KIND_SHIFT        62
#define CQS_CMD_TARGET_SHIFT      52
#define CQS_CMD_WAVE_SHIFT        44
#define CQS_CMD_PARAM_SHIFT       36
#define CQS_CMD_TAG_SHIFT         28
#define CQS_CMD_STAMP_MASK        0x0FFFFFFFu
#define CQS_CMD_PLAY              0u
#define CQS_CMD_SYNDROME          1u
#define CQS_CMD_FINAL             2u

/* --------------------------------------------------------------------------
 * Result beat on s_meas and map entries
 * -------------------------------------------------------------------------- */
#define CQS_MEAS_BITS_SHIFT       0
#define CQS_MEAS_MASK_SHIFT       8
#define CQS_MEAS_FEED_SHIFT       16
#define CQS_MEAS_TAG_SHIFT        24

#define CQS_MAP_SLOT_BITS         11
#define CQS_MAP_ROLE_SHIFT        9
#define CQS_MAP_INDEX_MASK        0x1FFu
#define CQS_ROLE_UNUSED           0u
#define CQS_ROLE_X                1u
#define CQS_ROLE_Z                2u
#define CQS_ROLE_DATA             3u

/* --------------------------------------------------------------------------
 * Result word on m_result
 * -------------------------------------------------------------------------- */
#define CQS_RES_EXP_MASK          0x000000000000FFFFull
#define CQS_RES_CORRECTED         16
#define CQS_RES_RAW               17
#define CQS_RES_VALID             18
#define CQS_RES_ABORTED           19
#define CQS_RES_BASIS             20
#define CQS_RES_TIMING            21
#define CQS_RES_READOUT           22
#define CQS_RES_ORDER_Z           23
#define CQS_RES_ORDER_X           24
#define CQS_RES_INVALID_Z         25
#define CQS_RES_INVALID_X         26
#define CQS_RES_FLIP_Z            27
#define CQS_RES_FLIP_X            28
#define CQS_RES_ROUNDS_SHIFT      32

#endif /* CQ_SEQ_REGS_H */
