/* Register header lookups for the testbench */

#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include "svdpi.h"
#include "tkn_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

int tkn_tb_reg(const char *name, int index);
int tkn_tb_const(const char *name);
long long tkn_tb_desc_word0(int op, int die, int row, int ptype, int mask, int policy, int lut);
void tkn_tb_cpl_fields(long long w0, long long w1, int *fields);

#ifdef __cplusplus
}
#endif

struct tb_name {
    const char *name;
    uint32_t value;
    uint32_t stride;
};

#define SCALAR(n) { #n, (uint32_t)(n), 0u }
#define TABLE(n) { #n, (uint32_t)n(0), (uint32_t)(n(1) - n(0)) }

static const struct tb_name tb_names[] = {
    /* Registers */
    SCALAR(TKN_ID), SCALAR(TKN_BUILD), SCALAR(TKN_CTRL), SCALAR(TKN_STATUS),
    SCALAR(TKN_IRQ_STATUS), SCALAR(TKN_IRQ_ENABLE),
    SCALAR(TKN_JQ_BASE_LO), SCALAR(TKN_JQ_BASE_HI), SCALAR(TKN_JQ_SIZE),
    SCALAR(TKN_JQ_HEAD), SCALAR(TKN_JQ_TAIL), SCALAR(TKN_JQ_FETCH),
    SCALAR(TKN_CQ_BASE_LO), SCALAR(TKN_CQ_BASE_HI), SCALAR(TKN_CQ_SIZE),
    SCALAR(TKN_CQ_TAIL), SCALAR(TKN_CQ_HEAD), SCALAR(TKN_CQ_RESV),
    SCALAR(TKN_SCRATCH_LO), SCALAR(TKN_SCRATCH_HI),
    SCALAR(TKN_ERASE_THR), SCALAR(TKN_RLT_CFG), SCALAR(TKN_RLT_FLUSH),
    SCALAR(TKN_RLT_AGE), SCALAR(TKN_RLT_AGE_NOW), SCALAR(TKN_SOFT_DELTA),
    SCALAR(TKN_RR_SPLIT), SCALAR(TKN_PAGE_LEVELS),
    TABLE(TKN_BF_THR), TABLE(TKN_RETRY_LO), TABLE(TKN_RETRY_HI), TABLE(TKN_LLR),
    SCALAR(TKN_TABLE_COMMIT), TABLE(TKN_RETRY_ACT_LO), TABLE(TKN_RETRY_ACT_HI),
    TABLE(TKN_LLR_ACT), TABLE(TKN_LEARNED_LO), TABLE(TKN_LEARNED_HI),
    SCALAR(TKN_CNT_CLEAN), SCALAR(TKN_CNT_CORRECTED), SCALAR(TKN_CNT_RECOVERED),
    SCALAR(TKN_CNT_ERASED), SCALAR(TKN_CNT_UNCORR), SCALAR(TKN_CNT_CRC_MISMATCH),
    SCALAR(TKN_CNT_CORR_BITS), SCALAR(TKN_CNT_BF_DECODES), SCALAR(TKN_CNT_BF_ITERS),
    SCALAR(TKN_CNT_READS), SCALAR(TKN_CNT_STREAM_ERR), SCALAR(TKN_CNT_READ_FAIL),
    SCALAR(TKN_CNT_SOFT_DECODES), SCALAR(TKN_CNT_SOFT_ITERS), SCALAR(TKN_STATS_CLEAR),
    TABLE(TKN_BIN_BITS), TABLE(TKN_BIN_FLIPS),

    /* Fields and reset values */
    SCALAR(TKN_ID_VALUE), SCALAR(TKN_BUILD_SOFT), SCALAR(TKN_BUILD_RLT),
    SCALAR(TKN_BUILD_DIES_SHIFT), SCALAR(TKN_BUILD_JOBS_SHIFT), SCALAR(TKN_BUILD_TAGS_SHIFT),
    SCALAR(TKN_CTRL_ENABLE), SCALAR(TKN_CTRL_DRAIN), SCALAR(TKN_CTRL_JQ_RESUME),
    SCALAR(TKN_CTRL_CQ_RESUME), SCALAR(TKN_STATUS_IDLE), SCALAR(TKN_STATUS_JQ_HALTED),
    SCALAR(TKN_STATUS_CQ_HALTED), SCALAR(TKN_STATUS_JOBS_SHIFT), SCALAR(TKN_STATUS_JOBS_MASK),
    SCALAR(TKN_STATUS_RCTX_SHIFT), SCALAR(TKN_STATUS_RCTX_MASK),
    SCALAR(TKN_IRQ_CQ_POST), SCALAR(TKN_IRQ_JQ_ERR), SCALAR(TKN_IRQ_CQ_ERR),
    SCALAR(TKN_IRQ_STREAM_ERR), SCALAR(TKN_IRQ_DRAINED), SCALAR(TKN_IRQ_HOST_ERR),
    SCALAR(TKN_ERASE_THR_RESET), SCALAR(TKN_RLT_CFG_RESET), SCALAR(TKN_SOFT_DELTA_RESET),
    SCALAR(TKN_RR_SPLIT_RESET), SCALAR(TKN_PAGE_LEVELS_RESET), SCALAR(TKN_BF_THR0_RESET),
    SCALAR(TKN_BF_THR1_RESET), SCALAR(TKN_BF_THR_SWEEP),
    SCALAR(TKN_BF_THRN_RESET), SCALAR(TKN_LLR_RESET), SCALAR(TKN_STATS_CLEAR_COUNTERS),
    SCALAR(TKN_STATS_CLEAR_BINS), SCALAR(TKN_DESC_BYTES), SCALAR(TKN_CPL_BYTES),
    SCALAR(TKN_TABLE_COMMIT_RETRY), SCALAR(TKN_TABLE_COMMIT_LLR), SCALAR(TKN_RLT_FLUSH_BUSY),
    SCALAR(TKN_OP_READ), SCALAR(TKN_OP_WRITE),
    SCALAR(TKN_POLICY_AUTO), SCALAR(TKN_POLICY_HARD), SCALAR(TKN_POLICY_SOFT1),
    SCALAR(TKN_POLICY_SOFT2), SCALAR(TKN_POLICY_SOFT3),
    SCALAR(TKN_ST_CLEAN), SCALAR(TKN_ST_CORRECTED), SCALAR(TKN_ST_RECOVERED),
    SCALAR(TKN_ST_ERASED), SCALAR(TKN_ST_UNCORRECTABLE), SCALAR(TKN_ST_CRC_MISMATCH),
    SCALAR(TKN_FL_READ_FAIL), SCALAR(TKN_FL_BUS_ERR), SCALAR(TKN_FL_INVALID),
    SCALAR(TKN_FL_UNSUPPORTED), SCALAR(TKN_FL_STATS_MISSING),
    SCALAR(TKN_DEC_NONE), SCALAR(TKN_DEC_BF), SCALAR(TKN_DEC_LSD),
    SCALAR(TKN_CODE_DEFAULT), SCALAR(TKN_CODE_LEARNED), SCALAR(TKN_CODE_NONE),
    SCALAR(TKN_CW_BITS), SCALAR(TKN_CW_WORDS), SCALAR(TKN_SECTOR_BYTES),
    SCALAR(TKN_META_BYTES),
};

static const struct tb_name *tb_find(const char *name)
{
    size_t i;

    for (i = 0; i < sizeof(tb_names) / sizeof(tb_names[0]); i++) {
        if (strcmp(tb_names[i].name, name) == 0) {
            return &tb_names[i];
        }
    }
    fprintf(stderr, "tkn_tb_regs: unknown name %s\n", name);
    return NULL;
}

/* Register offset, with the entry index for register tables */
int tkn_tb_reg(const char *name, int index)
{
    const struct tb_name *entry = tb_find(name);

    if (entry == NULL) {
        return -1;
    }
    if (index != 0 && entry->stride == 0) {
        fprintf(stderr, "tkn_tb_regs: %s is not a table\n", name);
        return -1;
    }
    return (int)(entry->value + (uint32_t)index * entry->stride);
}

/* Look up a constant of the register header, -1 when unknown */
int tkn_tb_const(const char *name)
{
    const struct tb_name *entry = tb_find(name);

    return entry == NULL ? -1 : (int)entry->value;
}

long long tkn_tb_desc_word0(int op, int die, int row, int ptype, int mask, int policy, int lut)
{
    return (long long)tkn_desc_word0((uint32_t)op, (uint32_t)die, (uint32_t)row,
                                     (uint32_t)ptype, (uint32_t)mask, (uint32_t)policy,
                                     (uint32_t)lut);
}

/* Split a completion record into its fields */
void tkn_tb_cpl_fields(long long w0, long long w1, int *fields)
{
    uint64_t word0 = (uint64_t)w0;
    uint64_t word1 = (uint64_t)w1;
    int level;

    fields[0] = (int)TKN_CPL_JOB_TAG(word0);
    fields[1] = (int)TKN_CPL_CW(word0);
    fields[2] = (int)TKN_CPL_STATUS(word0);
    fields[3] = (int)TKN_CPL_FLAGS(word0);
    fields[4] = (int)TKN_CPL_DECODER(word0);
    fields[5] = (int)TKN_CPL_CORR_BITS(word0);
    fields[6] = (int)TKN_CPL_ITERS(word0);
    fields[7] = (int)TKN_CPL_READS(word0);
    fields[8] = (int)TKN_CPL_LEVEL_CODE(word1);
    for (level = 1; level <= 7; level++) {
        fields[8 + level] = (int)TKN_CPL_LEVEL_OFFSET(word1, level);
    }
}
