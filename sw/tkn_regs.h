/* Takin-ECC register map, descriptor and completion formats */
#ifndef TKN_REGS_H
#define TKN_REGS_H

#include <stdint.h>

/* Identification */
#define TKN_ID                    0x000u
#define TKN_ID_VALUE              0x544B4E31u
#define TKN_BUILD                 0x004u
#define TKN_BUILD_SOFT            (1u << 0)
#define TKN_BUILD_RLT             (1u << 1)
#define TKN_BUILD_DIES_SHIFT      8
#define TKN_BUILD_DIES_MASK       (0xFu << 8)
#define TKN_BUILD_JOBS_SHIFT      16
#define TKN_BUILD_JOBS_MASK       (0x3Fu << 16)
#define TKN_BUILD_TAGS_SHIFT      24
#define TKN_BUILD_TAGS_MASK       (0x3Fu << 24)

/* Control and status */
#define TKN_CTRL                  0x008u
#define TKN_CTRL_ENABLE           (1u << 0)
#define TKN_CTRL_DRAIN            (1u << 1)
#define TKN_CTRL_JQ_RESUME        (1u << 8)
#define TKN_CTRL_CQ_RESUME        (1u << 9)
#define TKN_STATUS                0x00Cu
#define TKN_STATUS_IDLE           (1u << 0)
#define TKN_STATUS_JQ_HALTED      (1u << 1)
#define TKN_STATUS_CQ_HALTED      (1u << 2)
#define TKN_STATUS_JOBS_SHIFT     8
#define TKN_STATUS_JOBS_MASK      (0x3Fu << 8)
#define TKN_STATUS_RCTX_SHIFT     16
#define TKN_STATUS_RCTX_MASK      (0xFu << 16)

/* Interrupts */
#define TKN_IRQ_STATUS            0x010u
#define TKN_IRQ_ENABLE            0x014u
#define TKN_IRQ_CQ_POST           (1u << 0)
#define TKN_IRQ_JQ_ERR            (1u << 1)
#define TKN_IRQ_CQ_ERR            (1u << 2)
#define TKN_IRQ_STREAM_ERR        (1u << 3)
#define TKN_IRQ_DRAINED           (1u << 4)
#define TKN_IRQ_HOST_ERR          (1u << 5)

/* Job ring */
#define TKN_JQ_BASE_LO            0x020u
#define TKN_JQ_BASE_HI            0x024u
#define TKN_JQ_SIZE               0x028u
#define TKN_JQ_HEAD               0x02Cu
#define TKN_JQ_TAIL               0x030u
#define TKN_JQ_FETCH              0x034u

/* Completion ring */
#define TKN_CQ_BASE_LO            0x040u
#define TKN_CQ_BASE_HI            0x044u
#define TKN_CQ_SIZE               0x048u
#define TKN_CQ_TAIL               0x04Cu
#define TKN_CQ_HEAD               0x050u
#define TKN_CQ_RESV               0x054u

/* Soft scratch area */
#define TKN_SCRATCH_LO            0x060u
#define TKN_SCRATCH_HI            0x064u
#define TKN_SCRATCH_BYTES         6960u

/* Decode and recovery settings */
#define TKN_ERASE_THR             0x070u
#define TKN_ERASE_THR_RESET       128u
#define TKN_RLT_CFG               0x074u
#define TKN_RLT_CFG_SHIFT_MASK    0x1Fu
#define TKN_RLT_CFG_RESET         16u
#define TKN_RLT_FLUSH             0x078u
#define TKN_RLT_FLUSH_BUSY        (1u << 31)
#define TKN_RLT_AGE               0x07Cu
#define TKN_RLT_AGE_NOW           0x080u
#define TKN_SOFT_DELTA            0x084u
#define TKN_SOFT_DELTA_RESET      0x00080402u
#define TKN_RR_SPLIT              0x088u
#define TKN_RR_SPLIT_RETRY_MAX_MASK 0xFu
#define TKN_RR_SPLIT_PROBES_SHIFT 8
#define TKN_RR_SPLIT_PROBES_MASK  (0x7u << 8)
#define TKN_RR_SPLIT_STEP_SHIFT   16
#define TKN_RR_SPLIT_STEP_MASK    (0xFFu << 16)
#define TKN_RR_SPLIT_TRACK_EN     (1u << 24)
#define TKN_RR_SPLIT_RESET        0x01040208u
#define TKN_PAGE_LEVELS           0x08Cu
#define TKN_PAGE_LEVELS_RESET     0x08442A11u

/* Bit-flipping thresholds */
#define TKN_BF_THR(e)             (0x090u + 4u * (e))
#define TKN_BF_THR_ENTRIES        8
#define TKN_BF_THR_WMAX_MASK      0x7FFu
#define TKN_BF_THR_THR_SHIFT      16
#define TKN_BF_THR_THR_MASK       (0x7u << 16)
#define TKN_BF_THR_SWEEP          (1u << 20)
#define TKN_BF_THR0_RESET         0x00130004u
#define TKN_BF_THR1_RESET         0x00030060u
#define TKN_BF_THRN_RESET         0x000407FFu

/* Shadowed tables */
#define TKN_RETRY_LO(e)           (0x100u + 8u * (e))
#define TKN_RETRY_HI(e)           (0x104u + 8u * (e))
#define TKN_RETRY_ENTRIES         16
#define TKN_LLR(t)                (0x180u + 4u * (t))
#define TKN_LLR_TABLES            8
#define TKN_LLR_RESET             0xFDB97531u
#define TKN_TABLE_COMMIT          0x1A0u
#define TKN_TABLE_COMMIT_RETRY    (1u << 0)
#define TKN_TABLE_COMMIT_LLR      (1u << 1)
/* Read: a retry commit written and not yet taken by the recovery sequencer */
#define TKN_TABLE_COMMIT_PENDING  (1u << 0)
#define TKN_RETRY_ACT_LO(e)       (0x200u + 8u * (e))
#define TKN_RETRY_ACT_HI(e)       (0x204u + 8u * (e))
#define TKN_LLR_ACT(t)            (0x280u + 4u * (t))
#define TKN_LEARNED_LO(d)         (0x2C0u + 8u * (d))
#define TKN_LEARNED_HI(d)         (0x2C4u + 8u * (d))

/* Statistics */
#define TKN_CNT_CLEAN             0x300u
#define TKN_CNT_CORRECTED         0x304u
#define TKN_CNT_RECOVERED         0x308u
#define TKN_CNT_ERASED            0x30Cu
#define TKN_CNT_UNCORR            0x310u
#define TKN_CNT_CRC_MISMATCH      0x314u
#define TKN_CNT_CORR_BITS         0x318u
#define TKN_CNT_BF_DECODES        0x31Cu
#define TKN_CNT_BF_ITERS          0x320u
#define TKN_CNT_READS             0x324u
#define TKN_CNT_STREAM_ERR        0x328u
#define TKN_CNT_READ_FAIL         0x32Cu
#define TKN_CNT_SOFT_DECODES      0x330u
#define TKN_CNT_SOFT_ITERS        0x334u
#define TKN_STATS_CLEAR           0x340u
#define TKN_STATS_CLEAR_COUNTERS  (1u << 0)
#define TKN_STATS_CLEAR_BINS      (1u << 1)
#define TKN_BIN_BITS(b)           (0x380u + 4u * (b))
#define TKN_BIN_FLIPS(b)          (0x3A0u + 4u * (b))

/* Descriptor, 32 bytes */
#define TKN_DESC_BYTES            32u
#define TKN_OP_READ               1u
#define TKN_OP_WRITE              2u
#define TKN_POLICY_AUTO           0u
#define TKN_POLICY_HARD           1u
#define TKN_POLICY_SOFT1          2u
#define TKN_POLICY_SOFT2          3u
#define TKN_POLICY_SOFT3          4u
#define TKN_PTYPE_LOWER           0u
#define TKN_PTYPE_MIDDLE          1u
#define TKN_PTYPE_UPPER           2u
#define TKN_PTYPE_SLC             3u

static inline uint64_t tkn_desc_word0(uint32_t op, uint32_t die, uint32_t row, uint32_t ptype,
                                      uint32_t mask, uint32_t policy, uint32_t lut)
{
    return (uint64_t)(op & 0xFFu) | ((uint64_t)(die & 0x7u) << 8) |
           ((uint64_t)(row & 0xFFFFFFu) << 16) | ((uint64_t)(ptype & 0x3u) << 40) |
           ((uint64_t)(mask & 0xFFu) << 48) | ((uint64_t)(policy & 0xFu) << 56) |
           ((uint64_t)(lut & 0x7u) << 60);
}

/* Completion record, 16 bytes */
#define TKN_CPL_BYTES             16u
#define TKN_CPL_JOB_TAG(w0)       ((uint32_t)((w0) & 0xFFFFu))
#define TKN_CPL_CW(w0)            ((uint32_t)(((w0) >> 16) & 0x7u))
#define TKN_CPL_STATUS(w0)        ((uint32_t)(((w0) >> 20) & 0xFu))
#define TKN_CPL_FLAGS(w0)         ((uint32_t)(((w0) >> 24) & 0x1Fu))
#define TKN_CPL_DECODER(w0)       ((uint32_t)(((w0) >> 29) & 0x3u))
#define TKN_CPL_CORR_BITS(w0)     ((uint32_t)(((w0) >> 32) & 0x7FFFu))
#define TKN_CPL_ITERS(w0)         ((uint32_t)(((w0) >> 48) & 0x1Fu))
#define TKN_CPL_READS(w0)         ((uint32_t)(((w0) >> 56) & 0x1Fu))
#define TKN_CPL_LEVEL_CODE(w1)    ((uint32_t)((w1) & 0xFFu))
#define TKN_CPL_LEVEL_OFFSET(w1, l) ((int8_t)(((w1) >> (8 * (l))) & 0xFFu))

#define TKN_ST_CLEAN              0u
#define TKN_ST_CORRECTED          1u
#define TKN_ST_RECOVERED          2u
#define TKN_ST_ERASED             3u
#define TKN_ST_UNCORRECTABLE      4u
#define TKN_ST_CRC_MISMATCH       5u

#define TKN_FL_READ_FAIL          (1u << 0)
#define TKN_FL_BUS_ERR            (1u << 1)
#define TKN_FL_INVALID            (1u << 2)
#define TKN_FL_UNSUPPORTED        (1u << 3)
#define TKN_FL_STATS_MISSING      (1u << 4)

#define TKN_DEC_NONE              0u
#define TKN_DEC_BF                1u
#define TKN_DEC_LSD               2u

#define TKN_CODE_DEFAULT          17u
#define TKN_CODE_LEARNED          16u
#define TKN_CODE_NONE             0xFFu

/* Codeword geometry */
#define TKN_CW_BITS               18560u
#define TKN_CW_WORDS              1160u
#define TKN_SECTOR_BYTES          2048u
#define TKN_META_BYTES            32u
#define TKN_HOST_BEATS            260u

#endif
