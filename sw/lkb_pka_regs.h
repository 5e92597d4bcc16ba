/* Lakebed-PKA register and host bank map */

#ifndef LKB_PKA_REGS_H
#define LKB_PKA_REGS_H

/* AXI4-Lite register offsets (bytes) */
#define LKB_ID               0x00u
#define LKB_CTRL             0x04u
#define LKB_STATUS           0x08u
#define LKB_INT_EN           0x0Cu
#define LKB_INT_STATUS       0x10u
#define LKB_FLUSH            0x14u
#define LKB_JOB_DESC0        0x20u
#define LKB_JOB_DESC1        0x24u
#define LKB_JOB_DESC2        0x28u
#define LKB_JOB_DESC3        0x2Cu
#define LKB_JOB_SUBMIT       0x30u
#define LKB_CQ_HEAD0         0x40u
#define LKB_CQ_HEAD1         0x44u
#define LKB_CQ_POP           0x48u
#define LKB_ABORT_COUNT      0x50u
#define LKB_ABORT_THRESH     0x54u
#define LKB_RETIRED          0x58u
#define LKB_ECC_CORR         0x5Cu
#define LKB_ECC_UNCORR       0x60u
#define LKB_CYC_JOB          0x64u
#define LKB_CYC_MUL          0x68u
#define LKB_ELOG_STATUS      0x70u
#define LKB_ELOG_SEL         0x74u
#define LKB_ELOG_DATA0       0x78u
#define LKB_ELOG_DATA1       0x7Cu

/* Reset values */
#define LKB_ID_VALUE                0x4C4B4101u
#define LKB_ABORT_THRESH_RESET      4u

/* CTRL */
#define LKB_CTRL_ZEROIZE_SHIFT      0
#define LKB_CTRL_ZEROIZE_MASK       0x00000001u

/* STATUS */
#define LKB_STATUS_BUSY_SHIFT       0
#define LKB_STATUS_BUSY_MASK        0x00000001u
#define LKB_STATUS_SWEEP_SHIFT      1
#define LKB_STATUS_SWEEP_MASK       0x00000002u
#define LKB_STATUS_LOCKED_SHIFT     2
#define LKB_STATUS_LOCKED_MASK      0x00000004u
#define LKB_STATUS_JQ_LEVEL_SHIFT   4
#define LKB_STATUS_JQ_LEVEL_MASK    0x000000F0u
#define LKB_STATUS_CQ_LEVEL_SHIFT   8
#define LKB_STATUS_CQ_LEVEL_MASK    0x00000F00u
#define LKB_STATUS_OUT_OPEN_SHIFT   12
#define LKB_STATUS_OUT_OPEN_MASK    0x0000F000u

/* INT_EN and INT_STATUS */
#define LKB_INT_CQ_SHIFT            0
#define LKB_INT_CQ_MASK             0x00000001u
#define LKB_INT_LOCK_SHIFT          1
#define LKB_INT_LOCK_MASK           0x00000002u

/* FLUSH */
#define LKB_FLUSH_DISCARDED_SHIFT   0
#define LKB_FLUSH_DISCARDED_MASK    0x0000000Fu
#define LKB_FLUSH_RUNNING_SHIFT     4
#define LKB_FLUSH_RUNNING_MASK      0x00000010u
#define LKB_FLUSH_VALID_SHIFT       31
#define LKB_FLUSH_VALID_MASK        0x80000000u

/* JOB_DESC0 */
#define LKB_DESC0_OPCODE_SHIFT      0
#define LKB_DESC0_OPCODE_MASK       0x0000000Fu
#define LKB_DESC0_KEY_SLOT_SHIFT    4
#define LKB_DESC0_KEY_SLOT_MASK     0x00000010u
#define LKB_DESC0_IO_SLOT_SHIFT     5
#define LKB_DESC0_IO_SLOT_MASK      0x00000060u
#define LKB_DESC0_TAG_SHIFT         16
#define LKB_DESC0_TAG_MASK          0xFFFF0000u

/* JOB_DESC1 */
#define LKB_DESC1_NBITS_SHIFT       0
#define LKB_DESC1_NBITS_MASK        0x00001FFFu

/* JOB_DESC2 */
#define LKB_DESC2_PBITS_SHIFT       0
#define LKB_DESC2_PBITS_MASK        0x00001FFFu
#define LKB_DESC2_QBITS_SHIFT       16
#define LKB_DESC2_QBITS_MASK        0x1FFF0000u

/* JOB_DESC3 */
#define LKB_DESC3_EBITS_SHIFT       0
#define LKB_DESC3_EBITS_MASK        0x00001FFFu
#define LKB_DESC3_DBITS_SHIFT       16
#define LKB_DESC3_DBITS_MASK        0x1FFF0000u

/* Job opcodes */
#define LKB_JOB_MONTMUL             1u
#define LKB_JOB_MODEXP              2u
#define LKB_JOB_RSA_CRT             3u

/* CQ_HEAD0 */
#define LKB_CQ_TAG_SHIFT            0
#define LKB_CQ_TAG_MASK             0x0000FFFFu
#define LKB_CQ_STATUS_SHIFT         16
#define LKB_CQ_STATUS_MASK          0x00FF0000u
#define LKB_CQ_VALID_SHIFT          31
#define LKB_CQ_VALID_MASK           0x80000000u

/* Completion status codes */
#define LKB_STAT_OK                 0x00u
#define LKB_STAT_FAULT              0x01u
#define LKB_STAT_VERIFY             0x02u
#define LKB_STAT_CANCEL             0x03u
#define LKB_STAT_INVALID            0x04u

/* ABORT_COUNT and ABORT_THRESH */
#define LKB_ABORT_COUNT_MASK        0x000000FFu
#define LKB_ABORT_THRESH_MASK       0x000000FFu

/* ELOG_STATUS and ELOG_SEL */
#define LKB_ELOG_COUNT_SHIFT        0
#define LKB_ELOG_COUNT_MASK         0x0000001Fu
#define LKB_ELOG_SEL_MASK           0x0000000Fu
#define LKB_ELOG_DEPTH              16u

/* Error log entry, as a 64-bit value {ELOG_DATA1, ELOG_DATA0} */
#define LKB_ELOG_SOURCE_SHIFT       0
#define LKB_ELOG_SOURCE_MASK        0x000000000000000Full
#define LKB_ELOG_ACTION_SHIFT       4
#define LKB_ELOG_ACTION_MASK        0x0000000000000070ull
#define LKB_ELOG_CHAIN_SHIFT        7
#define LKB_ELOG_CHAIN_MASK         0x0000000000000080ull
#define LKB_ELOG_PE_SHIFT           8
#define LKB_ELOG_PE_MASK            0x0000000000001F00ull
#define LKB_ELOG_WORD_SHIFT         13
#define LKB_ELOG_WORD_MASK          0x00000000001FE000ull
#define LKB_ELOG_ITER_SHIFT         21
#define LKB_ELOG_ITER_MASK          0x000000001FE00000ull
#define LKB_ELOG_DETAIL_SHIFT       32
#define LKB_ELOG_DETAIL_MASK        0x0000FFFF00000000ull
#define LKB_ELOG_TAG_SHIFT          48
#define LKB_ELOG_TAG_MASK           0xFFFF000000000000ull

/* ECC detail: bank [14:12] and word address [11:0] of DETAIL */
#define LKB_ELOG_ECC_BANK_SHIFT     12
#define LKB_ELOG_ECC_BANK_MASK      0x7000u
#define LKB_ELOG_ECC_ADDR_MASK      0x0FFFu

/* Error log actions */
#define LKB_ACT_RETRY               1u
#define LKB_ACT_RETIRE              2u
#define LKB_ACT_ABORT               3u
#define LKB_ACT_LOCK                4u
#define LKB_ACT_FLUSH               5u
#define LKB_ACT_ROLLBACK            6u

/* Alarm sources */
#define LKB_SRC_NONE                0u
#define LKB_SRC_PE_CSA              1u
#define LKB_SRC_PE_REG              2u
#define LKB_SRC_PE_QADD             3u
#define LKB_SRC_PE_PASS             4u
#define LKB_SRC_RING                5u
#define LKB_SRC_FEED                6u
#define LKB_SRC_FIXBUS              7u
#define LKB_SRC_FADD                8u
#define LKB_SRC_RES_MUL             9u
#define LKB_SRC_RES_TAG             10u
#define LKB_SRC_RES_CTX             11u
#define LKB_SRC_SEQ                 12u
#define LKB_SRC_ECC                 13u
#define LKB_SRC_ARR_CTL             14u
#define LKB_SRC_VERIFY              15u

/* AXI responses */
#define LKB_RESP_OKAY               0u
#define LKB_RESP_SLVERR             2u

/* Host bank, byte addresses on the AXI4 window */
#define LKB_HB_SIZE                 0x4000u
#define LKB_HB_KEY_BASE             0x0000u
#define LKB_HB_KEY_STRIDE           0x1000u
#define LKB_HB_IO_BASE              0x2000u
#define LKB_HB_IO_STRIDE            0x0800u
#define LKB_HB_KEY(k)               (LKB_HB_KEY_BASE + (k) * LKB_HB_KEY_STRIDE)
#define LKB_HB_IO(j)                (LKB_HB_IO_BASE + (j) * LKB_HB_IO_STRIDE)
#define LKB_NUM_KEY_SLOTS           2u
#define LKB_NUM_IO_SLOTS            4u

/* Word offsets inside a key slot (32-bit words) */
#define LKB_KEY_OFF_N               0u
#define LKB_KEY_OFF_E               256u
#define LKB_KEY_OFF_P               512u
#define LKB_KEY_OFF_Q               576u
#define LKB_KEY_OFF_DP              640u
#define LKB_KEY_OFF_DQ              712u
#define LKB_KEY_OFF_QINV            784u

/* Word offsets inside an I/O slot (32-bit words) */
#define LKB_IO_OFF_A                0u
#define LKB_IO_OFF_B                128u
#define LKB_IO_OFF_OUT              256u
#define LKB_IO_OUT_WORDS            128u
#define LKB_IO_OFF_UNUSED           384u

/* Byte address of word w of a slot */
#define LKB_HB_KEY_WORD(k, w)       (LKB_HB_KEY(k) + 4u * (w))
#define LKB_HB_IO_WORD(j, w)        (LKB_HB_IO(j) + 4u * (w))

#endif /* LKB_PKA_REGS_H */
