/* Consistency checks of the register header, run at compile time */

#include "lkb_pka_regs.h"

#define FIELD_OK(mask, shift) ((((mask) >> (shift)) & 1u) == 1u && (((mask) >> (shift)) & (((mask) >> (shift)) + 1u)) == 0u)

/* Every mask starts at its shift and is contiguous */
_Static_assert(FIELD_OK(LKB_STATUS_BUSY_MASK, LKB_STATUS_BUSY_SHIFT), "STATUS.BUSY");
_Static_assert(FIELD_OK(LKB_STATUS_SWEEP_MASK, LKB_STATUS_SWEEP_SHIFT), "STATUS.SWEEP");
_Static_assert(FIELD_OK(LKB_STATUS_LOCKED_MASK, LKB_STATUS_LOCKED_SHIFT), "STATUS.LOCKED");
_Static_assert(FIELD_OK(LKB_STATUS_JQ_LEVEL_MASK, LKB_STATUS_JQ_LEVEL_SHIFT), "STATUS.JQ_LEVEL");
_Static_assert(FIELD_OK(LKB_STATUS_CQ_LEVEL_MASK, LKB_STATUS_CQ_LEVEL_SHIFT), "STATUS.CQ_LEVEL");
_Static_assert(FIELD_OK(LKB_STATUS_OUT_OPEN_MASK, LKB_STATUS_OUT_OPEN_SHIFT), "STATUS.OUT_OPEN");
_Static_assert(FIELD_OK(LKB_FLUSH_DISCARDED_MASK, LKB_FLUSH_DISCARDED_SHIFT), "FLUSH.DISCARDED");
_Static_assert(FIELD_OK(LKB_FLUSH_RUNNING_MASK, LKB_FLUSH_RUNNING_SHIFT), "FLUSH.RUNNING");
_Static_assert(FIELD_OK(LKB_FLUSH_VALID_MASK, LKB_FLUSH_VALID_SHIFT), "FLUSH.VALID");
_Static_assert(FIELD_OK(LKB_DESC0_OPCODE_MASK, LKB_DESC0_OPCODE_SHIFT), "DESC0.OPCODE");
_Static_assert(FIELD_OK(LKB_DESC0_KEY_SLOT_MASK, LKB_DESC0_KEY_SLOT_SHIFT), "DESC0.KEY_SLOT");
_Static_assert(FIELD_OK(LKB_DESC0_IO_SLOT_MASK, LKB_DESC0_IO_SLOT_SHIFT), "DESC0.IO_SLOT");
_Static_assert(FIELD_OK(LKB_DESC0_TAG_MASK, LKB_DESC0_TAG_SHIFT), "DESC0.TAG");
_Static_assert(FIELD_OK(LKB_DESC2_QBITS_MASK, LKB_DESC2_QBITS_SHIFT), "DESC2.QBITS");
_Static_assert(FIELD_OK(LKB_DESC3_DBITS_MASK, LKB_DESC3_DBITS_SHIFT), "DESC3.DBITS");
_Static_assert(FIELD_OK(LKB_CQ_STATUS_MASK, LKB_CQ_STATUS_SHIFT), "CQ_HEAD0.STATUS");
_Static_assert(FIELD_OK(LKB_CQ_VALID_MASK, LKB_CQ_VALID_SHIFT), "CQ_HEAD0.VALID");

/* Fields of one register do not overlap */
_Static_assert((LKB_STATUS_BUSY_MASK ^ LKB_STATUS_SWEEP_MASK ^ LKB_STATUS_LOCKED_MASK ^ LKB_STATUS_JQ_LEVEL_MASK
                ^ LKB_STATUS_CQ_LEVEL_MASK ^ LKB_STATUS_OUT_OPEN_MASK)
                   == (LKB_STATUS_BUSY_MASK | LKB_STATUS_SWEEP_MASK | LKB_STATUS_LOCKED_MASK
                       | LKB_STATUS_JQ_LEVEL_MASK | LKB_STATUS_CQ_LEVEL_MASK | LKB_STATUS_OUT_OPEN_MASK),
               "STATUS overlap");
_Static_assert((LKB_ELOG_SOURCE_MASK | LKB_ELOG_ACTION_MASK | LKB_ELOG_CHAIN_MASK | LKB_ELOG_PE_MASK
                | LKB_ELOG_WORD_MASK | LKB_ELOG_ITER_MASK) == 0x1FFFFFFFull,
               "error log low word fields");
_Static_assert((LKB_ELOG_DETAIL_MASK | LKB_ELOG_TAG_MASK) == 0xFFFFFFFF00000000ull, "error log high word fields");

/* Host bank map fills 16 KiB: two key slots, then four I/O slots */
_Static_assert(LKB_HB_KEY(LKB_NUM_KEY_SLOTS) == LKB_HB_IO_BASE, "key slots end at the I/O base");
_Static_assert(LKB_HB_IO(LKB_NUM_IO_SLOTS) == LKB_HB_SIZE, "I/O slots end at the top of HB");
_Static_assert(LKB_IO_OFF_OUT + LKB_IO_OUT_WORDS == LKB_IO_OFF_UNUSED, "output region size");
_Static_assert(LKB_HB_KEY_WORD(0, LKB_KEY_OFF_QINV) < LKB_HB_KEY(1), "key offsets inside the slot");
_Static_assert(LKB_HB_IO_WORD(0, 512u) == LKB_HB_IO(1), "I/O slot stride is 512 words");

int main(void) { return 0; }
