/* ========================================================================== */
/* scw_regs.h                                                                 */
/* Register addresses, fields and causes for software                         */
/* ========================================================================== */

#ifndef SCW_REGS_H
#define SCW_REGS_H

/* -------------------------------------------------------------------------- */
/* Register addresses, byte offsets from the block base                       */
/* -------------------------------------------------------------------------- */

#define SCW_REG_ID              0x0000u
#define SCW_REG_BUILD           0x0004u
#define SCW_REG_CTRL            0x0008u
#define SCW_REG_DEC             0x000Cu
#define SCW_REG_STATUS          0x0010u
#define SCW_REG_ERR             0x0014u
#define SCW_REG_IRQ_EN          0x0018u
#define SCW_REG_PROF_CMD        0x0020u
#define SCW_REG_PROF_STATUS     0x0024u
#define SCW_REG_ARM             0x0030u
#define SCW_REG_SNAP            0x0040u
#define SCW_REG_CNT_BASE        0x0044u
#define SCW_REG_HIST_BASE       0x0100u
#define SCW_REG_SLOT_BASE       0x1000u
#define SCW_REG_SLOT_STRIDE     0x1000u

#define SCW_REG_CNT(word)       (SCW_REG_CNT_BASE + 4u * (unsigned)(word))
#define SCW_REG_HIST(bin)       (SCW_REG_HIST_BASE + 4u * (unsigned)(bin))

#define SCW_ID_VALUE            0x53434C44u

/* -------------------------------------------------------------------------- */
/* Field helpers                                                              */
/* -------------------------------------------------------------------------- */

#define SCW_FIELD_GET(reg, name) \
    (((reg) & SCW_##name##_MASK) >> SCW_##name##_SHIFT)
#define SCW_FIELD_PUT(name, value) \
    (((unsigned)(value) << SCW_##name##_SHIFT) & SCW_##name##_MASK)

/* -------------------------------------------------------------------------- */
/* BUILD                                                                      */
/* -------------------------------------------------------------------------- */

#define SCW_BUILD_Z_SHIFT           0
#define SCW_BUILD_Z_MASK            0x000000FFu
#define SCW_BUILD_N_PROC_SHIFT      8
#define SCW_BUILD_N_PROC_MASK       0x00000F00u
#define SCW_BUILD_TX_PATH_SHIFT     12
#define SCW_BUILD_TX_PATH_MASK      0x00001000u
#define SCW_BUILD_HISTOGRAM_SHIFT   13
#define SCW_BUILD_HISTOGRAM_MASK    0x00002000u

/* -------------------------------------------------------------------------- */
/* CTRL                                                                       */
/* -------------------------------------------------------------------------- */

#define SCW_CTRL_TX_EN_SHIFT        0
#define SCW_CTRL_TX_EN_MASK         0x00000001u
#define SCW_CTRL_RX_EN_SHIFT        1
#define SCW_CTRL_RX_EN_MASK         0x00000002u
#define SCW_CTRL_TX_SLOT_SHIFT      2
#define SCW_CTRL_TX_SLOT_MASK       0x00000004u
#define SCW_CTRL_TX_SRST_SHIFT      4
#define SCW_CTRL_TX_SRST_MASK       0x00000010u
#define SCW_CTRL_RX_SRST_SHIFT      5
#define SCW_CTRL_RX_SRST_MASK       0x00000020u
#define SCW_CTRL_GATE_OPEN_SHIFT    8
#define SCW_CTRL_GATE_OPEN_MASK     0x00000100u

/* -------------------------------------------------------------------------- */
/* DEC                                                                        */
/* -------------------------------------------------------------------------- */

#define SCW_DEC_ITERS_SHIFT         0
#define SCW_DEC_ITERS_MASK          0x0000000Fu
#define SCW_DEC_OFFSET_SHIFT        8
#define SCW_DEC_OFFSET_MASK         0x00000300u
#define SCW_DEC_EARLY_STOP_SHIFT    12
#define SCW_DEC_EARLY_STOP_MASK     0x00001000u
#define SCW_DEC_ITERS_MIN           1u
#define SCW_DEC_OFFSET_RESET        1u

/* -------------------------------------------------------------------------- */
/* STATUS                                                                     */
/* -------------------------------------------------------------------------- */

#define SCW_STATUS_TX_RUN_SHIFT        0
#define SCW_STATUS_TX_RUN_MASK         0x00000001u
#define SCW_STATUS_TX_SLOT_SHIFT       1
#define SCW_STATUS_TX_SLOT_MASK        0x00000002u
#define SCW_STATUS_TX_PENDING_SHIFT    2
#define SCW_STATUS_TX_PENDING_MASK     0x00000004u
#define SCW_STATUS_RX_LOCK_SHIFT       3
#define SCW_STATUS_RX_LOCK_MASK        0x00000008u
#define SCW_STATUS_RX_SLOT_SHIFT       4
#define SCW_STATUS_RX_SLOT_MASK        0x00000010u
#define SCW_STATUS_RX_RUN_SHIFT        5
#define SCW_STATUS_RX_RUN_MASK         0x00000020u
#define SCW_STATUS_RX_ARMED_SHIFT      6
#define SCW_STATUS_RX_ARMED_MASK       0x00000040u
#define SCW_STATUS_SLOT_VALID_SHIFT    8
#define SCW_STATUS_SLOT_VALID_MASK     0x00000300u
#define SCW_STATUS_TX_IN_USE_SHIFT     10
#define SCW_STATUS_TX_IN_USE_MASK      0x00000C00u
#define SCW_STATUS_RX_IN_USE_SHIFT     12
#define SCW_STATUS_RX_IN_USE_MASK      0x00003000u
#define SCW_STATUS_COUNTDOWN_SHIFT     16
#define SCW_STATUS_COUNTDOWN_MASK      0x000F0000u
#define SCW_STATUS_CHAIN_FRAMES_SHIFT  24
#define SCW_STATUS_CHAIN_FRAMES_MASK   0xFF000000u

/* -------------------------------------------------------------------------- */
/* ERR and IRQ_EN bits                                                        */
/* -------------------------------------------------------------------------- */

#define SCW_ERR_SLOT_IN_USE     (1u << 0)
#define SCW_ERR_PROF_ILLEGAL    (1u << 1)
#define SCW_ERR_ARM_REFUSED     (1u << 2)
#define SCW_ERR_ITER_RANGE      (1u << 3)
#define SCW_ERR_RX_SLOT_INV     (1u << 4)
#define SCW_ERR_UNANNOUNCED     (1u << 5)
#define SCW_ERR_TX_SLOT_INV     (1u << 6)
#define SCW_ERR_ADDR            (1u << 7)
#define SCW_ERR_UNCORR          (1u << 8)
#define SCW_ERR_LOCK_LOSS       (1u << 9)
#define SCW_ERR_ALL             0x000003FFu

/* -------------------------------------------------------------------------- */
/* PROF_CMD and PROF_STATUS                                                   */
/* -------------------------------------------------------------------------- */

#define SCW_PROF_CMD_SLOT_SHIFT        0
#define SCW_PROF_CMD_SLOT_MASK         0x00000001u
#define SCW_PROF_CMD_LOAD_SHIFT        8
#define SCW_PROF_CMD_LOAD_MASK         0x00000100u

#define SCW_PROF_STATUS_VALID_SHIFT    0
#define SCW_PROF_STATUS_VALID_MASK     0x00000003u
#define SCW_PROF_STATUS_BUSY_SHIFT     2
#define SCW_PROF_STATUS_BUSY_MASK      0x00000004u
#define SCW_PROF_STATUS_CAUSE0_SHIFT   8
#define SCW_PROF_STATUS_CAUSE0_MASK    0x00000F00u
#define SCW_PROF_STATUS_CAUSE1_SHIFT   12
#define SCW_PROF_STATUS_CAUSE1_MASK    0x0000F000u

#define SCW_PROF_STATUS_CAUSE(reg, slot) \
    (((reg) >> (SCW_PROF_STATUS_CAUSE0_SHIFT + 4u * (unsigned)(slot))) & 0xFu)

/* Load cycles with BUSY high */
#define SCW_LOAD_CYCLES         30u

/* Load causes, the first rule that failed */
#define SCW_CAUSE_LEGAL         0u
#define SCW_CAUSE_ROWS          1u
#define SCW_CAUSE_DEGREE        2u
#define SCW_CAUSE_EDGES         3u
#define SCW_CAUSE_PARITY        4u
#define SCW_CAUSE_SHIFT         5u
#define SCW_CAUSE_MEMORY        6u

/* -------------------------------------------------------------------------- */
/* ARM                                                                        */
/* -------------------------------------------------------------------------- */

#define SCW_ARM_SLOT_SHIFT      0
#define SCW_ARM_SLOT_MASK       0x00000001u
#define SCW_ARM_LEAD_SHIFT      8
#define SCW_ARM_LEAD_MASK       0x00000F00u
#define SCW_ARM_LEAD_MIN        8u
#define SCW_ARM_LEAD_MAX        15u

/* Shortest chain, by the memory of the active TX slot */
#define SCW_ARM_CHAIN_MIN_M2    20u
#define SCW_ARM_CHAIN_MIN_M3    28u

/* -------------------------------------------------------------------------- */
/* SNAP                                                                       */
/* -------------------------------------------------------------------------- */

#define SCW_SNAP_TAKE           (1u << 0)
#define SCW_SNAP_CLEAR          (1u << 1)

/* -------------------------------------------------------------------------- */
/* Counter words, in address order from SCW_REG_CNT_BASE                      */
/* -------------------------------------------------------------------------- */

#define SCW_CNT_CORR_LO         0u
#define SCW_CNT_CORR_HI         1u
#define SCW_CNT_DEC_LO          2u
#define SCW_CNT_DEC_HI          3u
#define SCW_CNT_UNCORR_POS      4u
#define SCW_CNT_LOCK_GAIN       5u
#define SCW_CNT_LOCK_LOSS       6u
#define SCW_CNT_AW_MISS         7u
#define SCW_CNT_GAP_WORDS       8u
#define SCW_CNT_RX_SWITCHES     9u
#define SCW_CNT_UNANNOUNCED     10u
#define SCW_CNT_RX_BLOCKS       11u
#define SCW_CNT_RX_MARKED       12u
#define SCW_CNT_TX_BLOCKS       13u
#define SCW_CNT_UPDATES         14u
#define SCW_CNT_WORDS           15u

/* The high words hold bits 47 to 32 of the 48-bit counters. */
#define SCW_CNT_WIDE_BITS       48u

/* -------------------------------------------------------------------------- */
/* Profile slots                                                              */
/* -------------------------------------------------------------------------- */

#define SCW_SLOTS               2u
#define SCW_SLOT_MATRICES       4u
#define SCW_SLOT_ROWS_MAX       4u
#define SCW_SLOT_COLUMNS        24u

#define SCW_SLOT_ROWS_OFFSET    0x000u
#define SCW_SLOT_MEMORY_OFFSET  0x004u
#define SCW_SLOT_ENTRY_OFFSET   0x400u
#define SCW_SLOT_ROWS_MASK      0x00000007u
#define SCW_SLOT_MEMORY_MASK    0x00000003u
#define SCW_MEMORY_MIN          2u
#define SCW_MEMORY_MAX          3u
#define SCW_MEMORY_RESET        2u

#define SCW_ENTRY_SHIFT_SHIFT   0
#define SCW_ENTRY_SHIFT_MASK    0x000000FFu
#define SCW_ENTRY_NZ_SHIFT      16
#define SCW_ENTRY_NZ_MASK       0x00010000u

#define SCW_SLOT_BASE(slot) \
    (SCW_REG_SLOT_BASE + SCW_REG_SLOT_STRIDE * (unsigned)(slot))
#define SCW_SLOT_ROWS(slot) \
    (SCW_SLOT_BASE(slot) + SCW_SLOT_ROWS_OFFSET)
#define SCW_SLOT_MEMORY(slot) \
    (SCW_SLOT_BASE(slot) + SCW_SLOT_MEMORY_OFFSET)

/* Entry of matrix m, row j and column c */
#define SCW_SLOT_ENTRY(slot, m, j, c) \
    (SCW_SLOT_BASE(slot) + SCW_SLOT_ENTRY_OFFSET + \
     4u * ((4u * (unsigned)(m) + (unsigned)(j)) * SCW_SLOT_COLUMNS + (unsigned)(c)))

#define SCW_ENTRY_WORD(nz, shift) \
    (SCW_FIELD_PUT(ENTRY_NZ, (nz) != 0) | SCW_FIELD_PUT(ENTRY_SHIFT, (shift)))

#endif
