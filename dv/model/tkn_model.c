/* Takin-ECC reference model */

#include <stdio.h>
#include <string.h>
#include "tkn_model_int.h"
#include "tkn_code.h"
#include "tkn_regs.h"

tkn_code_t tkn_model_code_lib;
int tkn_model_loaded;
uint32_t tkn_model_reg[TKN_MODEL_REG_WORDS];

#define REG(addr) tkn_model_reg[((addr) >> 2) & (TKN_MODEL_REG_WORDS - 1)]

#define ERASE_THR_MASK   0x7FFFu
#define SOFT_DELTA_MASK  0xFFFFFFu
#define RR_SPLIT_MASK    0x01FF070Fu
#define PAGE_LEVELS_MASK 0x7F7F7F7Fu
#define BF_THR_MASK      0x001707FFu
#define RETRY_HI_MASK    0x00FFFFFFu
#define ACTIVE_FIRST     0x200u
#define ACTIVE_END       0x300u

/* Load the reset values of the register map */
void tkn_model_reset_regs(void)
{
    memset(tkn_model_reg, 0, sizeof tkn_model_reg);
    REG(TKN_ID) = TKN_ID_VALUE;
    REG(TKN_ERASE_THR) = TKN_ERASE_THR_RESET;
    REG(TKN_RLT_CFG) = TKN_RLT_CFG_RESET;
    REG(TKN_SOFT_DELTA) = TKN_SOFT_DELTA_RESET;
    REG(TKN_RR_SPLIT) = TKN_RR_SPLIT_RESET;
    REG(TKN_PAGE_LEVELS) = TKN_PAGE_LEVELS_RESET;
    for (int e = 0; e < TKN_BF_THR_ENTRIES; e++)
        REG(TKN_BF_THR(e)) = e == 0 ? TKN_BF_THR0_RESET :
                             e == 1 ? TKN_BF_THR1_RESET : TKN_BF_THRN_RESET;

    /* Retry entry e has every offset at -2, +2, -4, +4 and so on */
    for (int e = 0; e < TKN_RETRY_ENTRIES; e++) {
        int magnitude = 2 * (e / 2 + 1);
        uint32_t offset = (uint32_t)(uint8_t)(e % 2 ? magnitude : -magnitude);
        uint32_t lo = offset * 0x01010101u;
        uint32_t hi = offset * 0x00010101u;
        REG(TKN_RETRY_LO(e)) = lo;
        REG(TKN_RETRY_HI(e)) = hi;
        REG(TKN_RETRY_ACT_LO(e)) = lo;
        REG(TKN_RETRY_ACT_HI(e)) = hi;
    }
    for (int t = 0; t < TKN_LLR_TABLES; t++) {
        REG(TKN_LLR(t)) = TKN_LLR_RESET;
        REG(TKN_LLR_ACT(t)) = TKN_LLR_RESET;
    }
}

int tkn_model_init(const char *code_vh_path)
{
    tkn_model_loaded = 0;
    tkn_model_reset_regs();
    if (tkn_code_load(code_vh_path, &tkn_model_code_lib) != 0) {
        fprintf(stderr, "tkn_model: cannot load code from %s\n", code_vh_path);
        return -1;
    }
    if (tkn_model_code_derive() != 0)
        return -2;
    tkn_model_loaded = 1;
    return 0;
}

/* Mirror a register write */
void tkn_model_set_reg(int addr, int value)
{
    uint32_t a = (uint32_t)addr & 0xFFCu;
    uint32_t v = (uint32_t)value;

    if (a >= TKN_MODEL_REG_WORDS * 4u)
        return;

    /* Ignore writes to the active tables and counters */
    if (a >= ACTIVE_FIRST && a < ACTIVE_END)
        return;

    if (a == TKN_TABLE_COMMIT) {
        if (v & TKN_TABLE_COMMIT_RETRY) {
            for (int e = 0; e < TKN_RETRY_ENTRIES; e++) {
                REG(TKN_RETRY_ACT_LO(e)) = REG(TKN_RETRY_LO(e));
                REG(TKN_RETRY_ACT_HI(e)) = REG(TKN_RETRY_HI(e));
            }
        }
        if (v & TKN_TABLE_COMMIT_LLR)
            for (int t = 0; t < TKN_LLR_TABLES; t++)
                REG(TKN_LLR_ACT(t)) = REG(TKN_LLR(t));
        return;
    }

    if (a == TKN_ERASE_THR)
        v &= ERASE_THR_MASK;
    else if (a == TKN_RLT_CFG)
        v &= TKN_RLT_CFG_SHIFT_MASK;
    else if (a == TKN_SOFT_DELTA)
        v &= SOFT_DELTA_MASK;
    else if (a == TKN_RR_SPLIT)
        v &= RR_SPLIT_MASK;
    else if (a == TKN_PAGE_LEVELS)
        v &= PAGE_LEVELS_MASK;
    else if (a >= TKN_BF_THR(0) && a <= TKN_BF_THR(7))
        v &= BF_THR_MASK;
    else if (a >= TKN_RETRY_LO(0) && a <= TKN_RETRY_HI(15) && (a & 4u))
        v &= RETRY_HI_MASK;
    REG(a) = v;
}

int tkn_model_get_reg(int addr)
{
    return (int)REG((uint32_t)addr & 0xFFCu);
}

/* Fill a sector with random bytes and put the CRC in bytes 2076 to 2079 */
void tkn_model_make_sector(unsigned int seed, unsigned char *sector)
{
    uint64_t state = tkn_model_mix(0x5EC7000000000000ull ^ seed);
    unsigned int crc;

    for (int b = 0; b < TKN_MODEL_SECTOR - 4; b++)
        sector[b] = (unsigned char)(tkn_model_next(&state) >> 56);
    crc = tkn_model_crc32_buf(sector, TKN_MODEL_SECTOR - 4);
    for (int i = 0; i < 4; i++)
        sector[TKN_MODEL_SECTOR - 4 + i] = (unsigned char)(crc >> (8 * i));
}

void tkn_model_encode(const unsigned char *sector, int row, int cw,
                      unsigned short *words)
{
    static uint8_t info[TKN_MODEL_K];
    static uint8_t bits[TKN_MODEL_N];
    static uint8_t key[TKN_MODEL_N];

    tkn_model_sector_to_info(sector, info);
    tkn_model_encode_bits(info, bits);
    tkn_model_keystream(row, cw, key);
    for (int n = 0; n < TKN_MODEL_N; n++)
        bits[n] ^= key[n];
    tkn_model_bits_to_words(bits, words);
}

/* Flip stream bits as a binary symmetric channel */
int tkn_model_bsc(unsigned int seed, double rber, unsigned short *words)
{
    uint64_t state = tkn_model_mix(0xB5C0000000000000ull ^ seed);
    int flips = 0;

    if (rber <= 0.0)
        return 0;
    for (int w = 0; w < TKN_MODEL_WORDS; w++) {
        unsigned int mask = 0;
        for (int t = 0; t < 16; t++) {
            if (tkn_model_uniform(&state) < rber) {
                mask |= 1u << t;
                flips++;
            }
        }
        words[w] = (unsigned short)(words[w] ^ mask);
    }
    return flips;
}

/* Decide the hard-path outcome of raw (scrambled) stream bits */
int tkn_model_outcome_bits(const uint8_t *raw, int row, int cw,
                           unsigned char *sector, int *info,
                           uint8_t *decision)
{
    static uint8_t received[TKN_MODEL_N];
    static uint8_t key[TKN_MODEL_N];
    static uint8_t syn[TKN_MODEL_M];
    tkn_model_bf_t bf;
    int ones = 0;
    int erase_thr = (int)(REG(TKN_ERASE_THR) & ERASE_THR_MASK);

    for (int i = 0; i < 8; i++)
        info[i] = 0;
    tkn_model_keystream(row, cw, key);
    for (int n = 0; n < TKN_MODEL_N; n++) {
        ones += raw[n];
        received[n] = raw[n] ^ key[n];
    }
    info[4] = ones;

    /* Check erased first, on the raw ones count */
    if (ones >= TKN_MODEL_N - erase_thr) {
        tkn_model_syndrome(received, syn);
        info[0] = TKN_MODEL_ERASED;
        info[5] = tkn_model_weight(syn);
        info[6] = info[5];
        memcpy(decision, received, TKN_MODEL_N);
        tkn_model_info_to_sector(received, sector);
        return info[0];
    }

    tkn_model_bf_decode(received, decision, &REG(TKN_BF_THR(0)), &bf);
    tkn_model_info_to_sector(decision, sector);
    info[0] = bf.kind;
    info[1] = bf.kind != TKN_MODEL_BF_FAIL && tkn_model_sector_crc_ok(sector);
    info[2] = bf.iterations;
    info[3] = bf.corrected;
    info[5] = bf.weight_initial;
    info[6] = bf.weight_final;
    info[7] = bf.threshold_first;
    return info[0];
}

int tkn_model_read_outcome(const unsigned short *words, int row, int cw,
                           unsigned char *sector, int *info)
{
    static uint8_t raw[TKN_MODEL_N];
    static uint8_t decision[TKN_MODEL_N];

    tkn_model_words_to_bits(words, raw);
    return tkn_model_outcome_bits(raw, row, cw, sector, info, decision);
}

/* Convert column blocks of 128-bit DPI vectors, bit k of block j in word k/32 */
void tkn_model_blocks_to_bits(const svBitVecVal *blocks, uint8_t *bits)
{
    for (int j = 0; j < TKN_MODEL_COLS; j++)
        for (int k = 0; k < TKN_MODEL_Z; k++)
            bits[TKN_MODEL_Z * j + k] =
                (uint8_t)((blocks[4 * j + k / 32] >> (k % 32)) & 1u);
}

void tkn_model_bits_to_blocks(const uint8_t *bits, svBitVecVal *blocks)
{
    for (int j = 0; j < TKN_MODEL_COLS; j++) {
        for (int q = 0; q < 4; q++) {
            svBitVecVal word = 0;
            for (int b = 0; b < 32; b++)
                word |= (svBitVecVal)(bits[TKN_MODEL_Z * j + 32 * q + b] & 1u) << b;
            blocks[4 * j + q] = word;
        }
    }
}

int tkn_model_bf_blocks(const svBitVecVal *rx, svBitVecVal *dec, int *info)
{
    static uint8_t received[TKN_MODEL_N];
    static uint8_t decision[TKN_MODEL_N];
    static unsigned char sector[TKN_MODEL_SECTOR];
    tkn_model_bf_t bf;
    int ones = 0;

    tkn_model_blocks_to_bits(rx, received);
    for (int n = 0; n < TKN_MODEL_N; n++)
        ones += received[n];
    tkn_model_bf_decode(received, decision, &REG(TKN_BF_THR(0)), &bf);
    tkn_model_bits_to_blocks(decision, dec);
    tkn_model_info_to_sector(decision, sector);
    info[0] = bf.kind;
    info[1] = bf.kind != TKN_MODEL_BF_FAIL && tkn_model_sector_crc_ok(sector);
    info[2] = bf.iterations;
    info[3] = bf.corrected;
    info[4] = ones;
    info[5] = bf.weight_initial;
    info[6] = bf.weight_final;
    info[7] = bf.threshold_first;
    return info[0];
}

int tkn_model_syndrome_weight(const svBitVecVal *cw)
{
    static uint8_t bits[TKN_MODEL_N];
    static uint8_t syn[TKN_MODEL_M];

    tkn_model_blocks_to_bits(cw, bits);
    tkn_model_syndrome(bits, syn);
    return tkn_model_weight(syn);
}

/* Predict the record of a codeword whose first step ended with this read */
int tkn_model_predict_first(const unsigned short *words, int row, int cw,
                            int policy, int reads, int flags,
                            unsigned long long *record)
{
    static unsigned char sector[TKN_MODEL_SECTOR];
    int info[8];
    int status;
    int decoder = 0;
    int corrected = 0;
    int iterations = 0;
    int code = TKN_CODE_DEFAULT;

    tkn_model_read_outcome(words, row, cw, sector, info);
    if (info[0] == TKN_MODEL_ERASED) {
        status = TKN_ST_ERASED;
    } else if (info[0] != TKN_MODEL_BF_FAIL && info[1]) {
        status = info[0] == TKN_MODEL_CLEAN ? TKN_ST_CLEAN : TKN_ST_CORRECTED;
        decoder = info[0] == TKN_MODEL_CLEAN ? TKN_DEC_NONE : TKN_DEC_BF;
        corrected = info[3];
        iterations = info[2];
    } else {
        /* Hand the codeword to recovery under policy auto */
        if (policy != TKN_POLICY_HARD)
            return -1;
        status = info[0] == TKN_MODEL_BF_FAIL ? TKN_ST_UNCORRECTABLE : TKN_ST_CRC_MISMATCH;
        decoder = info[0] == TKN_MODEL_CLEAN ? TKN_DEC_NONE : TKN_DEC_BF;
        iterations = info[2];
        code = TKN_CODE_NONE;
    }

    record[0] = ((unsigned long long)(cw & 0x7) << 16) |
                ((unsigned long long)status << 20) |
                ((unsigned long long)(flags & 0x1F) << 24) |
                ((unsigned long long)decoder << 29) |
                ((unsigned long long)(corrected & 0x7FFF) << 32) |
                ((unsigned long long)(iterations & 0x1F) << 48) |
                ((unsigned long long)(reads & 0x1F) << 56);
    record[1] = (unsigned long long)code;
    return status;
}

/* Check a descriptor and return 0 when valid or a mask of reasons */
int tkn_model_desc_check(const unsigned long long *desc, int addr_w)
{
    unsigned int opcode = (unsigned int)(desc[0] & 0xFFu);
    unsigned int mask = (unsigned int)((desc[0] >> 48) & 0xFFu);
    unsigned int policy = (unsigned int)((desc[0] >> 56) & 0xFu);
    unsigned long long high = addr_w >= 64 ? 0ull : ~0ull << addr_w;
    int reasons = 0;

    if (opcode != TKN_OP_READ && opcode != TKN_OP_WRITE)
        reasons |= TKN_MODEL_DESC_OPCODE;
    if (mask == 0)
        reasons |= TKN_MODEL_DESC_MASK;
    if (opcode == TKN_OP_WRITE && mask != 0xFFu)
        reasons |= TKN_MODEL_DESC_MASK;
    if (opcode == TKN_OP_READ) {
        if (policy > TKN_POLICY_SOFT3)
            reasons |= TKN_MODEL_DESC_POLICY;
        if ((desc[2] & 7ull) || (desc[3] & 7ull) || (desc[2] & high) || (desc[3] & high))
            reasons |= TKN_MODEL_DESC_ADDRESS;
    }
    return reasons;
}
