/* Takin-ECC model self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>
#include "tkn_model_int.h"
#include "tkn_code.h"
#include "tkn_regs.h"

extern tkn_code_t tkn_model_code_lib;

static int passed;
static int failed;

static void check(int ok, const char *name, const char *detail)
{
    if (ok) {
        passed++;
        printf("PASS %s\n", name);
    } else {
        failed++;
        printf("FAIL %s: %s\n", name, detail);
    }
    fflush(stdout);
}

static void random_info(uint64_t *state, uint8_t *info)
{
    for (int n = 0; n < TKN_MODEL_K; n++)
        info[n] = (uint8_t)(tkn_model_next(state) >> 63);
}

/* Check the code structure */
static void test_structure(void)
{
    char detail[160];
    int cycles = tkn_model_four_cycles();

    snprintf(detail, sizeof detail, "%d circulants, row degree %d",
             tkn_model_code.circulants, tkn_model_code.max_row_degree);
    check(tkn_model_code.circulants == 551 && tkn_model_code.max_row_degree <= 37,
          "code_structure", detail);
    snprintf(detail, sizeof detail, "%d 4-cycles in the base matrix", cycles);
    check(cycles == 0, "code_no_4cycles", detail);
}

/* Compare the encoder with the code library */
static void test_encoder(void)
{
    static uint8_t info[TKN_MODEL_K];
    static uint8_t cw_model[TKN_MODEL_N];
    static uint8_t cw_lib[TKN_MODEL_N];
    static uint8_t syn[TKN_MODEL_M];
    uint64_t state = 11;
    int zero_model = 1;
    int zero_lib = 1;
    int same = 1;

    for (int trial = 0; trial < 20; trial++) {
        random_info(&state, info);
        if (trial == 0)
            memset(info, 0, sizeof info);
        if (trial == 1)
            memset(info, 1, sizeof info);
        tkn_model_encode_bits(info, cw_model);
        tkn_code_encode(&tkn_model_code_lib, info, cw_lib);
        tkn_model_syndrome(cw_model, syn);
        zero_model &= tkn_model_weight(syn) == 0;
        tkn_code_syndrome(&tkn_model_code_lib, cw_model, syn);
        zero_lib &= tkn_model_weight(syn) == 0;
        same &= memcmp(cw_model, cw_lib, TKN_MODEL_N) == 0;
    }
    check(zero_model, "encoder_zero_syndrome", "model syndrome of an encoded word is not zero");
    check(zero_lib, "encoder_library_syndrome", "library syndrome of an encoded word is not zero");
    check(same, "encoder_matches_library", "model and library encoders differ");
}

/* Check the scrambler known answers */
static void test_scrambler(const char *kat_path)
{
    FILE *file = fopen(kat_path, "r");
    char line[256];
    char detail[200] = "";
    int checked = 0;
    int wrong = 0;
    int bad_lines = 0;

    if (!file) {
        snprintf(detail, sizeof detail, "cannot open %s", kat_path);
        check(0, "scrambler_kat", detail);
        return;
    }
    while (fgets(line, sizeof line, file)) {
        unsigned int row;
        int cw;
        int index;
        unsigned int word;
        if (line[0] == '#' || line[0] == '\n')
            continue;
        if (sscanf(line, "%x %d %d %x", &row, &cw, &index, &word) != 4) {
            bad_lines++;
            continue;
        }
        checked++;
        if (tkn_model_scrambler_word((int)row, cw, index) != word) {
            wrong++;
            snprintf(detail, sizeof detail, "row %06X cw %d word %d: model %04X, expected %04X",
                     row, cw, index, tkn_model_scrambler_word((int)row, cw, index), word);
        }
    }
    fclose(file);
    if (bad_lines)
        snprintf(detail, sizeof detail, "%d unparsed lines", bad_lines);
    else if (checked == 0)
        snprintf(detail, sizeof detail, "no known answers in the file");
    check(checked > 0 && wrong == 0 && bad_lines == 0, "scrambler_kat", detail);
}

/* Check the CRC and sector layout */
static void test_crc(void)
{
    static const unsigned char text[] = "123456789";
    static unsigned char sector[TKN_MODEL_SECTOR];
    char detail[120];
    unsigned int value = tkn_model_crc32_buf(text, 9);
    unsigned int stored;
    uLong reference;

    snprintf(detail, sizeof detail, "crc32(\"123456789\") = %08X", value);
    check(value == 0xCBF43926u, "crc_known_answer", detail);

    tkn_model_make_sector(7, sector);
    reference = crc32(0L, Z_NULL, 0);
    reference = crc32(reference, sector, TKN_MODEL_SECTOR - 4);
    stored = (unsigned int)sector[2076] | ((unsigned int)sector[2077] << 8) |
             ((unsigned int)sector[2078] << 16) | ((unsigned int)sector[2079] << 24);
    check(stored == (unsigned int)reference && tkn_model_sector_crc_ok(sector),
          "crc_sector_layout", "metadata bytes 28 to 31 do not hold the zlib CRC");
    sector[100] ^= 0x10;
    check(!tkn_model_sector_crc_ok(sector), "crc_detects_error", "corrupted sector passes");
}

/* Read a clean codeword through the stream */
static void test_clean_read(void)
{
    static unsigned char sector[TKN_MODEL_SECTOR];
    static unsigned char decoded[TKN_MODEL_SECTOR];
    static unsigned short words[TKN_MODEL_WORDS];
    int info[8];
    char detail[160];

    tkn_model_make_sector(21, sector);
    tkn_model_encode(sector, 0x04A211, 3, words);
    tkn_model_read_outcome(words, 0x04A211, 3, decoded, info);
    snprintf(detail, sizeof detail, "kind %d crc %d iterations %d", info[0], info[1], info[2]);
    check(info[0] == TKN_MODEL_CLEAN && info[1] && info[2] == 0 &&
          memcmp(sector, decoded, TKN_MODEL_SECTOR) == 0, "read_clean", detail);

    /* The wrong codeword index leaves the word scrambled */
    tkn_model_read_outcome(words, 0x04A211, 2, decoded, info);
    check(info[0] != TKN_MODEL_CLEAN, "read_wrong_keystream", "wrong keystream gives a codeword");
}

/*
 * Slow bit-flipping decoder for comparison. It recomputes the syndrome with
 * the code library after every column block and takes each bit's checks from
 * the library's syndrome of a unit vector.
 */
static int (*ref_checks)[4];
static int *ref_weight;

static void ref_build(void)
{
    static uint8_t bits[TKN_MODEL_N];
    static uint8_t syn[TKN_MODEL_M];

    ref_checks = calloc(TKN_MODEL_N, sizeof *ref_checks);
    ref_weight = calloc(TKN_MODEL_N, sizeof *ref_weight);
    memset(bits, 0, sizeof bits);
    for (int n = 0; n < TKN_MODEL_N; n++) {
        bits[n] = 1;
        tkn_code_syndrome(&tkn_model_code_lib, bits, syn);
        bits[n] = 0;
        for (int c = 0; c < TKN_MODEL_M; c++)
            if (syn[c] && ref_weight[n] < 4)
                ref_checks[n][ref_weight[n]++] = c;
    }
}

static uint32_t ref_entry(const uint32_t *table, int weight)
{
    int chosen = -1;

    for (int e = 7; e >= 0; e--)
        if (weight <= (int)(table[e] & 0x7FF))
            chosen = e;
    if (chosen < 0)
        chosen = 7;
    return table[chosen];
}

static int ref_threshold(const uint32_t *table, int weight)
{
    return (int)((ref_entry(table, weight) >> 16) & 7);
}

static int ref_sweep(const uint32_t *table, int weight)
{
    return (int)((ref_entry(table, weight) >> 20) & 1);
}

static void ref_decode(const uint8_t *r, uint8_t *d, const uint32_t *table,
                       tkn_model_bf_t *result)
{
    static uint8_t syn[TKN_MODEL_M];
    int threshold;
    int sweep;
    int weight_129 = 0;

    memset(result, 0, sizeof *result);
    memcpy(d, r, TKN_MODEL_N);
    tkn_code_syndrome(&tkn_model_code_lib, d, syn);
    result->weight_initial = tkn_model_weight(syn);
    if (result->weight_initial == 0) {
        result->kind = TKN_MODEL_CLEAN;
        return;
    }
    threshold = ref_threshold(table, result->weight_initial);
    sweep = ref_sweep(table, result->weight_initial);
    result->threshold_first = threshold;
    result->kind = TKN_MODEL_BF_FAIL;

    for (int iteration = 1; iteration <= 8 && result->kind == TKN_MODEL_BF_FAIL; iteration++) {
        if (iteration > 1) {
            threshold = ref_threshold(table, weight_129);
            sweep = ref_sweep(table, weight_129);
        }
        result->iterations = iteration;
        for (int j = 0; j < TKN_MODEL_COLS; j++) {
            uint8_t flip[TKN_MODEL_Z];
            for (int k = 0; k < TKN_MODEL_Z; k++) {
                int n = TKN_MODEL_Z * j + k;
                int u = 0;
                int w = ref_weight[n];
                int x = d[n] != r[n];
                for (int e = 0; e < w; e++)
                    u += syn[ref_checks[n][e]];
                /* The lowest-numbered check of a staircase bit is its lower row */
                if (w == 4)
                    flip[k] = u >= 1 && u + x >= threshold;
                else
                    flip[k] = u == w || (x && u >= 1) || (sweep && w == 2 && syn[ref_checks[n][0]]);
            }
            for (int k = 0; k < TKN_MODEL_Z; k++)
                d[TKN_MODEL_Z * j + k] ^= flip[k];
            tkn_code_syndrome(&tkn_model_code_lib, d, syn);
            if (j == 129)
                weight_129 = tkn_model_weight(syn);
            if (tkn_model_weight(syn) == 0) {
                result->kind = TKN_MODEL_BF_OK;
                break;
            }
        }
    }
    tkn_code_syndrome(&tkn_model_code_lib, d, syn);
    result->weight_final = tkn_model_weight(syn);
    for (int n = 0; n < TKN_MODEL_N; n++)
        result->corrected += d[n] != r[n];
}

static void make_received(uint64_t *state, double rber, uint8_t *cw, uint8_t *r, int *errors)
{
    static uint8_t info[TKN_MODEL_K];

    random_info(state, info);
    tkn_model_encode_bits(info, cw);
    *errors = 0;
    for (int n = 0; n < TKN_MODEL_N; n++) {
        r[n] = cw[n];
        if (tkn_model_uniform(state) < rber) {
            r[n] ^= 1;
            (*errors)++;
        }
    }
}

/* Check the bit-flipping decoder */
static void test_bf(void)
{
    static uint8_t cw[TKN_MODEL_N];
    static uint8_t r[TKN_MODEL_N];
    static uint8_t d[TKN_MODEL_N];
    static uint8_t d_ref[TKN_MODEL_N];
    static const uint32_t reset_table[8] = {
        0x00130004, 0x00030060, 0x000407FF, 0x000407FF,
        0x000407FF, 0x000407FF, 0x000407FF, 0x000407FF
    };
    static const uint32_t stepped_table[8] = {
        0x00020004, 0x00030010, 0x00040040, 0x00050100,
        0x00060200, 0x00070300, 0x00010380, 0x00060390
    };
    char detail[200];
    uint64_t state = 99;
    tkn_model_bf_t model;
    tkn_model_bf_t ref;
    int ok;

    /* Select thresholds */
    ok = tkn_model_bf_threshold(reset_table, 0) == 3 &&
         tkn_model_bf_sweep(reset_table, 4) == 1 &&
         tkn_model_bf_sweep(reset_table, 5) == 0 &&
         tkn_model_bf_threshold(reset_table, 96) == 3 &&
         tkn_model_bf_threshold(reset_table, 97) == 4 &&
         tkn_model_bf_threshold(stepped_table, 4) == 2 &&
         tkn_model_bf_threshold(stepped_table, 5) == 3 &&
         tkn_model_bf_threshold(stepped_table, 0x390) == 6 &&
         tkn_model_bf_threshold(stepped_table, 0x391) == 6 &&
         tkn_model_bf_threshold(stepped_table, 2000) == 6;
    check(ok, "bf_threshold_select", "table lookup differs from the first-match rule");

    /* Decode single errors in every column, three positions each */
    {
        char columns[120] = "";
        int failing = 0;
        int late = 0;
        int first_bad = -1;
        int last_bad = -1;
        int errors;
        make_received(&state, 0.0, cw, r, &errors);
        for (int j = 0; j < TKN_MODEL_COLS; j++) {
            int column_ok = 1;
            for (int k = 0; k < TKN_MODEL_Z; k += 63) {
                int n = TKN_MODEL_Z * j + k;
                r[n] ^= 1;
                tkn_model_bf_decode(r, d, reset_table, &model);
                r[n] ^= 1;
                if (model.kind != TKN_MODEL_BF_OK || model.corrected != 1 ||
                    memcmp(d, cw, TKN_MODEL_N) != 0)
                    column_ok = 0;
                else if (model.iterations != 1)
                    late++;
            }
            if (!column_ok) {
                failing++;
                if (first_bad < 0)
                    first_bad = j;
                last_bad = j;
            }
        }
        if (failing)
            snprintf(columns, sizeof columns, "%d columns fail, %d to %d", failing, first_bad,
                     last_bad);
        printf("  single errors: %d columns fail, %d decodes took more than one iteration\n",
               failing, late);
        check(failing == 0, "bf_single_error", columns);
    }

    /* Decode low weights to the sent word */
    ok = 1;
    for (int trial = 0; trial < 40; trial++) {
        int errors;
        make_received(&state, 0.0, cw, r, &errors);
        for (int e = 0; e < 1 + trial % 12; e++)
            r[tkn_model_next(&state) % TKN_MODEL_N] ^= 1;
        tkn_model_bf_decode(r, d, reset_table, &model);
        if (model.kind != TKN_MODEL_BF_OK || memcmp(d, cw, TKN_MODEL_N) != 0) {
            ok = 0;
            snprintf(detail, sizeof detail, "trial %d: kind %d iterations %d", trial,
                     model.kind, model.iterations);
        }
    }
    check(ok, "bf_low_weight", detail);

    /* Compare with the slow decoder, thresholds, stop rule and counts */
    ref_build();
    static const double rates[] = {3e-4, 5e-4, 5e-4, 1e-3, 1e-3, 2e-3, 4e-3, 2e-2};
    const uint32_t *tables[] = {reset_table, stepped_table};
    int compared = 0;
    int successes = 0;
    int failures = 0;
    int multi = 0;
    ok = 1;
    for (int t = 0; t < 2; t++) {
        for (size_t i = 0; i < sizeof rates / sizeof rates[0]; i++) {
            int errors;
            make_received(&state, rates[i], cw, r, &errors);
            tkn_model_bf_decode(r, d, tables[t], &model);
            ref_decode(r, d_ref, tables[t], &ref);
            compared++;
            successes += model.kind == TKN_MODEL_BF_OK;
            failures += model.kind == TKN_MODEL_BF_FAIL;
            multi += model.iterations > 1;
            if (model.kind != ref.kind || model.iterations != ref.iterations ||
                model.corrected != ref.corrected || model.threshold_first != ref.threshold_first ||
                model.weight_initial != ref.weight_initial ||
                model.weight_final != ref.weight_final || memcmp(d, d_ref, TKN_MODEL_N) != 0) {
                ok = 0;
                snprintf(detail, sizeof detail,
                         "table %d rate %g: kind %d/%d iterations %d/%d corrected %d/%d "
                         "weight %d/%d", t, rates[i], model.kind, ref.kind, model.iterations,
                         ref.iterations, model.corrected, ref.corrected, model.weight_final,
                         ref.weight_final);
            }
            if (model.kind == TKN_MODEL_BF_FAIL && (model.iterations != 8 || model.weight_final == 0))
                ok = 0;
        }
    }
    printf("  compared %d words: %d decoded, %d failed, %d took more than one iteration\n",
           compared, successes, failures, multi);
    check(ok, "bf_matches_slow_decoder", detail);
    check(successes > 0 && failures > 0 && multi > 0, "bf_comparison_coverage",
          "comparison set lacks successes, failures or multi-iteration decodes");

    /* Run 8 iterations at threshold 7, which flips no information bit */
    {
        uint32_t stuck[8];
        int errors;
        for (int e = 0; e < 8; e++)
            stuck[e] = 0x000707FF;
        make_received(&state, 1e-3, cw, r, &errors);
        tkn_model_bf_decode(r, d, stuck, &model);
        snprintf(detail, sizeof detail, "kind %d iterations %d corrected %d", model.kind,
                 model.iterations, model.corrected);
        check(model.kind == TKN_MODEL_BF_FAIL && model.iterations == 8 &&
              memcmp(d, r, TKN_MODEL_K) == 0, "bf_no_flip_fails", detail);
    }
}

/* Check the register mirror and its use in the read path */
static void test_registers(void)
{
    static unsigned char sector[TKN_MODEL_SECTOR];
    static unsigned short words[TKN_MODEL_WORDS];
    static unsigned short noisy[TKN_MODEL_WORDS];
    int info[8];
    char detail[160];
    int ok;

    tkn_model_reset_regs();
    ok = (uint32_t)tkn_model_get_reg(TKN_RETRY_LO(0)) == 0xFEFEFEFEu &&
         (uint32_t)tkn_model_get_reg(TKN_RETRY_HI(0)) == 0x00FEFEFEu &&
         (uint32_t)tkn_model_get_reg(TKN_RETRY_LO(15)) == 0x10101010u &&
         (uint32_t)tkn_model_get_reg(TKN_RETRY_ACT_HI(15)) == 0x00101010u &&
         (uint32_t)tkn_model_get_reg(TKN_LLR_ACT(3)) == TKN_LLR_RESET &&
         tkn_model_get_reg(TKN_ERASE_THR) == 128 &&
         (uint32_t)tkn_model_get_reg(TKN_BF_THR(0)) == TKN_BF_THR0_RESET &&
         (uint32_t)tkn_model_get_reg(TKN_BF_THR(1)) == TKN_BF_THR1_RESET &&
         (uint32_t)tkn_model_get_reg(TKN_BF_THR(7)) == TKN_BF_THRN_RESET;
    check(ok, "regs_reset_values", "a reset value differs from the register map");

    tkn_model_set_reg(TKN_RETRY_LO(2), 0x01020304);
    tkn_model_set_reg(TKN_RETRY_HI(2), 0x7F050607);
    ok = (uint32_t)tkn_model_get_reg(TKN_RETRY_ACT_LO(2)) == 0xFCFCFCFCu &&
         tkn_model_get_reg(TKN_RETRY_HI(2)) == 0x00050607;
    tkn_model_set_reg(TKN_TABLE_COMMIT, TKN_TABLE_COMMIT_RETRY);
    ok &= tkn_model_get_reg(TKN_RETRY_ACT_LO(2)) == 0x01020304 &&
          tkn_model_get_reg(TKN_RETRY_ACT_HI(2)) == 0x00050607 &&
          tkn_model_get_reg(TKN_TABLE_COMMIT) == 0;
    check(ok, "regs_retry_commit", "shadow and active retry copies do not follow the commit");

    /* Pass threshold writes to the decoder */
    tkn_model_make_sector(5, sector);
    tkn_model_encode(sector, 0x123, 1, words);
    memcpy(noisy, words, sizeof noisy);
    noisy[40] ^= 0x0100;
    noisy[900] ^= 0x0003;
    tkn_model_read_outcome(noisy, 0x123, 1, sector, info);
    ok = info[0] == TKN_MODEL_BF_OK && info[1] && info[3] == 3 && info[7] == 3;
    for (int e = 0; e < 8; e++)
        tkn_model_set_reg(TKN_BF_THR(e), 0x000707FF);
    tkn_model_read_outcome(noisy, 0x123, 1, sector, info);
    ok &= info[0] == TKN_MODEL_BF_FAIL && info[2] == 8 && !info[1];
    snprintf(detail, sizeof detail, "kind %d iterations %d", info[0], info[2]);
    check(ok, "regs_bf_thr_used", detail);
    tkn_model_reset_regs();
}

/* Detect erased words on the raw ones count */
static void test_erased(void)
{
    static unsigned short words[TKN_MODEL_WORDS];
    static unsigned char sector[TKN_MODEL_SECTOR];
    int info[8];
    int ok;
    char detail[160];

    tkn_model_reset_regs();
    for (int w = 0; w < TKN_MODEL_WORDS; w++)
        words[w] = 0xFFFF;
    ok = tkn_model_read_outcome(words, 7, 0, sector, info) == TKN_MODEL_ERASED &&
         info[4] == TKN_MODEL_N;

    /* Place 128 zeros on the boundary of the reset threshold */
    for (int w = 0; w < 128; w++)
        words[w * 9] = 0xFFFE;
    ok &= tkn_model_read_outcome(words, 7, 0, sector, info) == TKN_MODEL_ERASED &&
          info[4] == TKN_MODEL_N - 128;
    words[1] = 0xFFFE;
    ok &= tkn_model_read_outcome(words, 7, 0, sector, info) != TKN_MODEL_ERASED &&
          info[4] == TKN_MODEL_N - 129;
    snprintf(detail, sizeof detail, "kind %d ones %d", info[0], info[4]);
    check(ok, "erased_threshold", detail);

    tkn_model_set_reg(TKN_ERASE_THR, 0);
    ok = tkn_model_read_outcome(words, 7, 0, sector, info) != TKN_MODEL_ERASED;
    for (int w = 0; w < TKN_MODEL_WORDS; w++)
        words[w] = 0xFFFF;
    ok &= tkn_model_read_outcome(words, 7, 0, sector, info) == TKN_MODEL_ERASED;
    check(ok, "erased_threshold_register", "ERASE_THR write not followed");
    tkn_model_reset_regs();
}

/* Check the DPI block wrappers and completion prediction */
static void test_wrappers(void)
{
    static unsigned char sector[TKN_MODEL_SECTOR];
    static unsigned char decoded[TKN_MODEL_SECTOR];
    static unsigned short words[TKN_MODEL_WORDS];
    static uint8_t raw[TKN_MODEL_N];
    static uint8_t key[TKN_MODEL_N];
    static svBitVecVal rx[4 * TKN_MODEL_COLS];
    static svBitVecVal dec[4 * TKN_MODEL_COLS];
    unsigned long long record[2];
    unsigned long long desc[4];
    int info_read[8];
    int info_blocks[8];
    int ok;
    int status;

    tkn_model_make_sector(77, sector);
    tkn_model_encode(sector, 0x1F000, 5, words);
    tkn_model_bsc(3, 1e-3, words);
    tkn_model_read_outcome(words, 0x1F000, 5, decoded, info_read);

    tkn_model_words_to_bits(words, raw);
    tkn_model_keystream(0x1F000, 5, key);
    memset(rx, 0, sizeof rx);
    for (int n = 0; n < TKN_MODEL_N; n++)
        rx[n / 32] |= (svBitVecVal)(raw[n] ^ key[n]) << (n % 32);
    ok = tkn_model_syndrome_weight(rx) == info_read[5];
    tkn_model_bf_blocks(rx, dec, info_blocks);
    for (int i = 0; i < 8; i++)
        if (i != 4)
            ok &= info_blocks[i] == info_read[i];
    ok &= tkn_model_syndrome_weight(dec) == 0 && memcmp(decoded, sector, TKN_MODEL_SECTOR) == 0;
    ok &= (dec[0] & 0xFFu) == sector[0];
    check(ok && info_read[0] == TKN_MODEL_BF_OK, "dpi_blocks_match_read", "block path differs");

    /* Predict records */
    status = tkn_model_predict_first(words, 0x1F000, 5, TKN_POLICY_AUTO, 1, 0, record);
    ok = status == TKN_ST_CORRECTED && TKN_CPL_STATUS(record[0]) == TKN_ST_CORRECTED &&
         TKN_CPL_CW(record[0]) == 5 && TKN_CPL_DECODER(record[0]) == TKN_DEC_BF &&
         (int)TKN_CPL_CORR_BITS(record[0]) == info_read[3] &&
         (int)TKN_CPL_ITERS(record[0]) == info_read[2] && TKN_CPL_READS(record[0]) == 1 &&
         TKN_CPL_LEVEL_CODE(record[1]) == TKN_CODE_DEFAULT && (record[1] >> 8) == 0;
    tkn_model_encode(sector, 0x1F000, 5, words);
    ok &= tkn_model_predict_first(words, 0x1F000, 5, TKN_POLICY_HARD, 1, 0, record) == TKN_ST_CLEAN &&
          TKN_CPL_CORR_BITS(record[0]) == 0 && TKN_CPL_DECODER(record[0]) == TKN_DEC_NONE;
    tkn_model_bsc(4, 2e-2, words);
    ok &= tkn_model_predict_first(words, 0x1F000, 5, TKN_POLICY_AUTO, 1, 0, record) == -1;
    ok &= tkn_model_predict_first(words, 0x1F000, 5, TKN_POLICY_HARD, 2, TKN_FL_READ_FAIL, record) ==
              TKN_ST_UNCORRECTABLE &&
          TKN_CPL_ITERS(record[0]) == 8 && TKN_CPL_CORR_BITS(record[0]) == 0 &&
          TKN_CPL_FLAGS(record[0]) == TKN_FL_READ_FAIL && TKN_CPL_READS(record[0]) == 2 &&
          TKN_CPL_LEVEL_CODE(record[1]) == TKN_CODE_NONE;
    check(ok, "predict_first_records", "a predicted record field is wrong");

    /* Check descriptors */
    desc[0] = tkn_desc_word0(TKN_OP_READ, 3, 0x04A211, 0, 0xFF, TKN_POLICY_AUTO, 0);
    desc[1] = 0x1234;
    desc[2] = 0x100000;
    desc[3] = 0x200000;
    ok = tkn_model_desc_check(desc, 40) == 0;
    desc[2] = 0x100004;
    ok &= tkn_model_desc_check(desc, 40) == TKN_MODEL_DESC_ADDRESS;
    desc[2] = 1ull << 40;
    ok &= tkn_model_desc_check(desc, 40) == TKN_MODEL_DESC_ADDRESS;
    desc[2] = 0x100000;
    desc[0] = tkn_desc_word0(TKN_OP_READ, 3, 0x04A211, 0, 0x00, 5, 0);
    ok &= tkn_model_desc_check(desc, 40) == (TKN_MODEL_DESC_MASK | TKN_MODEL_DESC_POLICY);
    desc[0] = tkn_desc_word0(TKN_OP_WRITE, 1, 0x340, 0, 0x7F, 9, 0);
    ok &= tkn_model_desc_check(desc, 40) == TKN_MODEL_DESC_MASK;
    desc[0] = tkn_desc_word0(3, 1, 0x340, 0, 0xFF, 0, 0);
    ok &= tkn_model_desc_check(desc, 40) == TKN_MODEL_DESC_OPCODE;
    check(ok, "desc_check", "descriptor validity differs from the rules");
}

/* Program one page with encoded sectors */
static void program_page(int die, int row, int ptype, unsigned int seed, unsigned short *page)
{
    static unsigned char sector[TKN_MODEL_SECTOR];

    for (int cw = 0; cw < TKN_MODEL_PAGE_CWS; cw++) {
        tkn_model_make_sector(seed + (unsigned int)cw, sector);
        tkn_model_encode(sector, row, cw, page + cw * TKN_MODEL_WORDS);
    }
    tkn_model_tlc_program(die, row, ptype, page);
}

static int best_offset(int die, int row, int ptype, int level, int measured)
{
    char offsets[7] = {0};
    double best = 2.0;
    int where = 0;

    for (int o = -60; o <= 20; o++) {
        double rber;
        offsets[level - 1] = (char)o;
        rber = measured ? tkn_model_tlc_rber(die, row, ptype, offsets)
                        : tkn_model_tlc_expected_rber(ptype, offsets);
        if (rber < best) {
            best = rber;
            where = o;
        }
    }
    return where;
}

static void test_tlc(void)
{
    static unsigned short page[TKN_MODEL_PAGE_WORDS];
    static unsigned short words[TKN_MODEL_WORDS];
    static unsigned short again[TKN_MODEL_WORDS];
    static unsigned char sector[TKN_MODEL_SECTOR];
    static const char zero[7] = {0};
    static const double targets[] = {1e-4, 1e-3, 3e-3};
    char detail[200];
    int ok;

    /* Check the Gray mapping against the default page-level table */
    ok = 1;
    for (int s = 0; s < 8; s++) {
        for (int p = 0; p < 3; p++)
            ok &= tkn_model_tlc_ideal_bit(s, p) == ((tkn_model_tlc_gray(s) >> p) & 1);
        if (s > 0) {
            int diff = tkn_model_tlc_gray(s) ^ tkn_model_tlc_gray(s - 1);
            int page_bit = ((TKN_PAGE_LEVELS_RESET >> (s - 1)) & 1) ? 1
                         : ((TKN_PAGE_LEVELS_RESET >> (8 + s - 1)) & 1) ? 2 : 4;
            ok &= diff == page_bit;
        }
    }
    ok &= tkn_model_tlc_gray(0) == 7;
    check(ok, "tlc_gray_mapping", "mapping does not follow the default page levels");

    /* Read fresh cells nearly clean and an unprogrammed page as erased */
    tkn_model_tlc_reset();
    tkn_model_tlc_config(0.0, 0.0, 1);
    for (int p = 0; p < 3; p++)
        program_page(0, 0x100, p, 1000 + 10 * (unsigned int)p, page);
    {
        double rber = tkn_model_tlc_rber(0, 0x100, 0, zero) + tkn_model_tlc_rber(0, 0x100, 1, zero) +
                      tkn_model_tlc_rber(0, 0x100, 2, zero);
        snprintf(detail, sizeof detail, "fresh RBER %.2e", rber / 3);
        check(rber / 3 < 2e-5, "tlc_fresh_rber", detail);
    }
    {
        int info[8];
        tkn_model_tlc_read(1, 0x555, 1, zero, 2, words);
        tkn_model_read_outcome(words, 0x555, 2, sector, info);
        snprintf(detail, sizeof detail, "kind %d ones %d", info[0], info[4]);
        check(info[0] == TKN_MODEL_ERASED, "tlc_unprogrammed_erased", detail);
    }

    /* Measure the chosen RBER at the default levels on programmed pages */
    for (size_t t = 0; t < sizeof targets / sizeof targets[0]; t++) {
        double measured = 0.0;
        tkn_model_tlc_reset();
        tkn_model_tlc_config(0.0, 10.0, 5);
        ok = tkn_model_tlc_set_rber(targets[t]) == 0;
        for (int p = 0; p < 3; p++)
            program_page(2, 0x2000, p, 2000 + 10 * (unsigned int)p, page);
        for (int p = 0; p < 3; p++)
            measured += tkn_model_tlc_rber(2, 0x2000, p, zero) / 3.0;
        snprintf(detail, sizeof detail, "target %.1e: retention %.3f, measured %.3e", targets[t],
                 tkn_model_tlc_retention(), measured);
        printf("  %s\n", detail);
        ok &= measured > 0.75 * targets[t] && measured < 1.25 * targets[t];
        check(ok, "tlc_set_rber", detail);
    }
    check(tkn_model_tlc_set_rber(1e-12) != 0, "tlc_set_rber_unreachable",
          "a target below the fresh RBER was accepted");

    /* Repeat a read and expect nearly the same bits */
    {
        int errors_first = tkn_model_tlc_read(2, 0x2000, 2, zero, 4, words);
        int errors_second = tkn_model_tlc_read(2, 0x2000, 2, zero, 4, again);
        int differ = 0;
        for (int w = 0; w < TKN_MODEL_WORDS; w++)
            differ += __builtin_popcount((unsigned int)(words[w] ^ again[w]));
        snprintf(detail, sizeof detail, "errors %d and %d, %d bits differ", errors_first,
                 errors_second, differ);
        printf("  %s\n", detail);
        check(differ > 0 && differ * 3 < errors_first + 3, "tlc_repeat_read", detail);
    }

    /* Read through the cell model and compare with the codeword */
    {
        static unsigned char sent[TKN_MODEL_SECTOR];
        static unsigned short clean[TKN_MODEL_WORDS];
        int errors = tkn_model_tlc_read(2, 0x2000, 1, zero, 6, words);
        int differ = 0;
        tkn_model_make_sector(2000 + 10 + 6, sent);
        tkn_model_encode(sent, 0x2000, 6, clean);
        for (int w = 0; w < TKN_MODEL_WORDS; w++)
            differ += __builtin_popcount((unsigned int)(words[w] ^ clean[w]));
        snprintf(detail, sizeof detail, "read reports %d errors, %d bits differ from the codeword",
                 errors, differ);
        check(errors > 0 && errors == differ, "tlc_read_path", detail);
    }

    /* Read an SLC page at level 4 only */
    {
        double rber;
        double expected;
        program_page(3, 0x40, 3, 3000, page);
        rber = tkn_model_tlc_rber(3, 0x40, 3, zero);
        expected = tkn_model_tlc_expected_rber(3, zero);
        snprintf(detail, sizeof detail, "SLC RBER %.2e, expected %.2e", rber, expected);
        printf("  %s\n", detail);
        check(rber > 0.75 * expected && rber < 1.25 * expected, "tlc_slc_page", detail);
    }

    /* Fill a row and read one page at the chosen RBER */
    {
        double rber;
        double expected;
        tkn_model_tlc_fill_row(5, 0x500, 7);
        rber = tkn_model_tlc_rber(5, 0x500, 1, zero);
        expected = tkn_model_tlc_expected_rber(1, zero);
        snprintf(detail, sizeof detail, "middle page RBER %.2e, expected %.2e", rber, expected);
        printf("  %s\n", detail);
        check(rber > 0.75 * expected && rber < 1.25 * expected, "tlc_fill_row", detail);
    }

    /* Follow the valleys of levels 7 and 3 down with retention */
    {
        int analytic[2][2];
        int measured[2][2];
        static const double retention[2] = {0.5, 2.5};
        ok = 1;
        for (int i = 0; i < 2; i++) {
            tkn_model_tlc_reset();
            tkn_model_tlc_config(retention[i], 0.0, 9);
            for (int p = 0; p < 3; p++)
                program_page(4, 0x300, p, 4000 + 10 * (unsigned int)p, page);
            analytic[i][0] = best_offset(4, 0x300, 2, 7, 0);
            measured[i][0] = best_offset(4, 0x300, 2, 7, 1);
            analytic[i][1] = best_offset(4, 0x300, 2, 3, 0);
            measured[i][1] = best_offset(4, 0x300, 2, 3, 1);
            for (int l = 0; l < 2; l++) {
                int gap = analytic[i][l] - measured[i][l];
                ok &= gap >= -4 && gap <= 4;
            }
        }
        snprintf(detail, sizeof detail,
                 "level 7 best offset %d -> %d (measured %d -> %d), level 3 %d -> %d",
                 analytic[0][0], analytic[1][0], measured[0][0], measured[1][0],
                 analytic[0][1], analytic[1][1]);
        printf("  %s\n", detail);
        ok &= analytic[1][0] < analytic[0][0] && measured[1][0] < measured[0][0] &&
              analytic[1][1] <= analytic[0][1] && analytic[1][0] < analytic[1][1];
        check(ok, "tlc_valley_moves", detail);
    }
    tkn_model_tlc_reset();
}

/*
 * Gaussian soft channel for the layered decoder: the sent bit maps to +1 or
 * -1, noise of the given sigma is added, and the value is cut into the eight
 * bins of the reset LLR table (level by |y| against 0.2, 0.4 and 0.7).
 */
static void make_soft(uint64_t *state, double sigma, uint8_t *cw, int8_t *llr, int *errors)
{
    static uint8_t info[TKN_MODEL_K];
    static const int magnitude[4] = {1, 3, 5, 7};

    random_info(state, info);
    tkn_model_encode_bits(info, cw);
    *errors = 0;
    for (int n = 0; n < TKN_MODEL_N; n++) {
        double y = (cw[n] ? -1.0 : 1.0) + sigma * tkn_model_gauss_hash(tkn_model_next(state));
        double a = y < 0 ? -y : y;
        int level = a < 0.2 ? 0 : a < 0.4 ? 1 : a < 0.7 ? 2 : 3;
        int h = y < 0;
        *errors += h != cw[n];
        llr[n] = (int8_t)(h ? -magnitude[level] : magnitude[level]);
    }
}

/*
 * Slow layered min-sum for comparison. It keeps every message in a table
 * indexed by check and bit, evaluates the flags from full syndromes of each
 * layer, and compares every decision before and after a layer.
 */
static int ref_lms_layer_ok(const int8_t *app, int row)
{
    static uint8_t bits[TKN_MODEL_N];
    static uint8_t syn[TKN_MODEL_M];

    for (int n = 0; n < TKN_MODEL_N; n++)
        bits[n] = app[n] < 0;
    tkn_code_syndrome(&tkn_model_code_lib, bits, syn);
    for (int r = 0; r < TKN_MODEL_Z; r++)
        if (syn[TKN_MODEL_Z * row + r])
            return 0;
    return 1;
}

static int ref_lms(const int8_t *llr, uint8_t *decision, int *iterations, int *layers_run)
{
    static int8_t app[TKN_MODEL_N];
    static int8_t before[TKN_MODEL_N];
    static int8_t msg[TKN_MODEL_M][40];
    const tkn_code_t *lib = &tkn_model_code_lib;
    int flags[TKN_MODEL_ROWS] = {0};
    int success = 0;

    memset(msg, 0, sizeof msg);
    memcpy(app, llr, TKN_MODEL_N);
    *layers_run = 0;
    for (int it = 1; it <= 20 && !success; it++) {
        *iterations = it;
        for (int p = 0; p < TKN_MODEL_ROWS && !success; p++) {
            int row = lib->layer_order[p];
            int start = lib->layer_start[p];
            int deg = lib->layer_deg[p];
            int all = 1;
            memcpy(before, app, TKN_MODEL_N);
            flags[p] = ref_lms_layer_ok(app, row);
            for (int r = 0; r < TKN_MODEL_Z; r++) {
                int c = TKN_MODEL_Z * row + r;
                int q[40] = {0};
                int v[40];
                int sorted[40] = {0};
                int sign = 0;
                for (int e = 0; e < deg; e++) {
                    int col = lib->layer_edge_col[start + e];
                    v[e] = TKN_MODEL_Z * col + (r + lib->shift[row][col]) % TKN_MODEL_Z;
                    q[e] = app[v[e]] - msg[c][e];
                    q[e] = q[e] > 31 ? 31 : q[e] < -31 ? -31 : q[e];
                    sorted[e] = abs(q[e]);
                    sign ^= q[e] < 0;
                }
                /* Sort the magnitudes; the first smallest in edge order is idx */
                for (int a = 0; a < deg; a++)
                    for (int b = a + 1; b < deg; b++)
                        if (sorted[b] < sorted[a]) {
                            int t = sorted[a];
                            sorted[a] = sorted[b];
                            sorted[b] = t;
                        }
                int idx = 0;
                while (abs(q[idx]) != sorted[0])
                    idx++;
                for (int e = 0; e < deg; e++) {
                    int m = (3 * (e == idx ? sorted[1] : sorted[0]) + 1) / 4;
                    if (m > 15)
                        m = 15;
                    int out = (sign ^ (q[e] < 0)) ? -m : m;
                    int value = q[e] + out;
                    msg[c][e] = (int8_t)out;
                    app[v[e]] = (int8_t)(value > 63 ? 63 : value < -63 ? -63 : value);
                }
            }
            for (int n = 0; n < TKN_MODEL_N; n++) {
                if ((app[n] < 0) == (before[n] < 0))
                    continue;
                for (int k = 0; k < tkn_model_code.weight[n / TKN_MODEL_Z]; k++)
                    flags[lib->row_layer[tkn_model_code.row[n / TKN_MODEL_Z][k]]] = 0;
            }
            (*layers_run)++;
            for (int l = 0; l < TKN_MODEL_ROWS; l++)
                all &= flags[l];
            success = all;
        }
    }
    for (int n = 0; n < TKN_MODEL_N; n++)
        decision[n] = app[n] < 0;
    if (!success) {
        static uint8_t syn[TKN_MODEL_M];
        tkn_code_syndrome(&tkn_model_code_lib, decision, syn);
        success = tkn_model_weight(syn) == 0;
    }
    return success;
}

/* Check the bit-exact layered min-sum decoder */
static void test_lms(void)
{
    static uint8_t cw[TKN_MODEL_N];
    static uint8_t d[TKN_MODEL_N];
    static uint8_t d_ref[TKN_MODEL_N];
    static int8_t llr[TKN_MODEL_N];
    static char llr_dpi[TKN_MODEL_N];
    static char app[TKN_MODEL_N];
    static svBitVecVal dec[4 * TKN_MODEL_COLS];
    static uint8_t dec_bits[TKN_MODEL_N];
    char detail[200];
    uint64_t state = 4242;
    tkn_model_lms_t result;
    int info[8];
    int errors;
    int ok;

    check(tkn_model_layers_derive() == 0, "lms_layers", "the layer tables do not match the code");

    /* Decode a noiseless word in the first pass, one more flag per layer */
    make_soft(&state, 0.0, cw, llr, &errors);
    tkn_model_lms_run(llr, d, &result);
    ok = result.success && result.iterations == 1 && result.layers == TKN_MODEL_ROWS &&
         !result.final_check && result.weight == 0 && memcmp(d, cw, TKN_MODEL_N) == 0;
    for (int p = 0; p < TKN_MODEL_ROWS; p++)
        ok &= result.flag_trace[p] == (1u << (p + 1)) - 1u;
    snprintf(detail, sizeof detail, "success %d iterations %d layers %d flags after layer 14 %04X",
             result.success, result.iterations, result.layers, result.flag_trace[14]);
    check(ok, "lms_noiseless", detail);

    /* Run the same word through the DPI wrapper */
    for (int n = 0; n < TKN_MODEL_N; n++)
        llr_dpi[n] = (char)llr[n];
    ok = tkn_model_lms_decode(llr_dpi, dec, info) == 1 && info[0] == 1 && info[1] == 1 &&
         info[2] == 15 && info[3] == 0 && info[4] == 0 && info[7] == 0;
    tkn_model_blocks_to_bits(dec, dec_bits);
    tkn_model_lms_app(app);
    ok &= memcmp(dec_bits, cw, TKN_MODEL_N) == 0;
    for (int n = 0; n < TKN_MODEL_N; n++)
        ok &= (app[n] < 0) == cw[n] && app[n] != 0 && app[n] >= -63 && app[n] <= 63;
    check(ok, "lms_dpi_wrapper", "the DPI decode differs from the direct decode");

    /* Correct a noisy word in more than one iteration */
    make_soft(&state, 0.42, cw, llr, &errors);
    tkn_model_lms_run(llr, d, &result);
    snprintf(detail, sizeof detail, "%d hard errors: success %d iterations %d layers %d", errors,
             result.success, result.iterations, result.layers);
    printf("  noisy word: %s\n", detail);
    check(result.success && result.iterations > 1 && !result.final_check &&
          memcmp(d, cw, TKN_MODEL_N) == 0 && errors > 100, "lms_noisy_corrects", detail);

    /* Fail a word after 20 iterations and the final check */
    make_soft(&state, 0.75, cw, llr, &errors);
    tkn_model_lms_run(llr, d, &result);
    snprintf(detail, sizeof detail, "%d hard errors: success %d iterations %d layers %d weight %d",
             errors, result.success, result.iterations, result.layers, result.weight);
    printf("  failing word: %s\n", detail);
    check(!result.success && result.iterations == 20 && result.layers == 300 &&
          result.final_check && result.weight > 0, "lms_fails_after_20", detail);

    /*
     * Succeed by the final check alone: this word reaches a codeword late in
     * iteration 20, before all flags could be set again.
     */
    {
        uint64_t late = 45;
        int iterations;
        int layers;
        int success;
        make_soft(&late, 0.48, cw, llr, &errors);
        tkn_model_lms_run(llr, d, &result);
        success = ref_lms(llr, d_ref, &iterations, &layers);
        snprintf(detail, sizeof detail,
                 "%d hard errors: success %d iterations %d layers %d final check %d flags %04X",
                 errors, result.success, result.iterations, result.layers, result.final_check,
                 result.flag_trace[TKN_MODEL_LMS_ITERATIONS * TKN_MODEL_ROWS - 1]);
        printf("  late word: %s\n", detail);
        check(result.success && result.final_check && result.iterations == 20 &&
              result.layers == 300 && result.weight == 0 &&
              result.flag_trace[TKN_MODEL_LMS_ITERATIONS * TKN_MODEL_ROWS - 1] != 0x7FFF &&
              memcmp(d, cw, TKN_MODEL_N) == 0 && success && iterations == 20 &&
              memcmp(d, d_ref, TKN_MODEL_N) == 0, "lms_final_check", detail);
    }

    /* Compare with the slow decoder over several noise levels */
    {
        static const double sigmas[] = {0.3, 0.45, 0.46, 0.47, 0.48, 0.48, 0.5, 0.6};
        int outcomes[2] = {0, 0};
        ok = 1;
        detail[0] = '\0';
        for (size_t i = 0; i < sizeof sigmas / sizeof sigmas[0]; i++) {
            int iterations;
            int layers;
            int success;
            make_soft(&state, sigmas[i], cw, llr, &errors);
            /* Stretch one word to the APP limits and give another zero LLRs */
            for (int n = 0; n < TKN_MODEL_N && i == 2; n++)
                llr[n] = (int8_t)(9 * llr[n]);
            for (int n = 0; n < TKN_MODEL_N && i == 3; n++)
                llr[n] = (int8_t)(llr[n] == 1 || llr[n] == -1 ? 0 : llr[n]);
            tkn_model_lms_run(llr, d, &result);
            success = ref_lms(llr, d_ref, &iterations, &layers);
            outcomes[result.success]++;
            if (success != result.success || iterations != result.iterations ||
                layers != result.layers || memcmp(d, d_ref, TKN_MODEL_N) != 0) {
                ok = 0;
                snprintf(detail, sizeof detail, "sigma %.2f: success %d/%d iterations %d/%d layers %d/%d",
                         sigmas[i], result.success, success, result.iterations, iterations,
                         result.layers, layers);
            }
        }
        printf("  compared %d words with the slow decoder: %d decoded, %d failed\n",
               outcomes[0] + outcomes[1], outcomes[1], outcomes[0]);
        check(ok, "lms_matches_slow_decoder", detail);
    }
}

/* Check the floating-point decoders on exact Gaussian LLRs */
static void test_float(void)
{
    static uint8_t cw[TKN_MODEL_N];
    static uint8_t d[TKN_MODEL_N];
    static uint8_t info[TKN_MODEL_K];
    static double llr[TKN_MODEL_N];
    static const double sigmas[3] = {0.0, 0.42, 0.8};
    static const char *const names[2] = {"sum-product", "scaled min-sum"};
    char detail[200];
    uint64_t state = 31337;

    for (int s = 0; s < 3; s++) {
        int errors = 0;
        random_info(&state, info);
        tkn_model_encode_bits(info, cw);
        for (int n = 0; n < TKN_MODEL_N; n++) {
            double y = (cw[n] ? -1.0 : 1.0) + sigmas[s] * tkn_model_gauss_hash(tkn_model_next(&state));
            llr[n] = s == 0 ? y : 2.0 * y / (sigmas[s] * sigmas[s]);
            errors += (y < 0) != cw[n];
        }
        for (int a = 0; a < 2; a++) {
            int algorithm = a == 0 ? TKN_MODEL_FLOAT_SP : TKN_MODEL_FLOAT_MS;
            tkn_model_float_t result;
            int same;
            char name[40];
            tkn_model_float_decode(algorithm, llr, d, &result);
            same = memcmp(d, cw, TKN_MODEL_N) == 0;
            snprintf(detail, sizeof detail, "%s, %d hard errors: success %d in %d iterations", names[a],
                     errors, result.success, result.iterations);
            printf("  %s\n", detail);
            snprintf(name, sizeof name, "float_%s_%s", a == 0 ? "sp" : "ms",
                     s == 0 ? "noiseless" : s == 1 ? "corrects" : "fails");
            if (s == 0)
                check(result.success && result.iterations == 0 && same, name, detail);
            else if (s == 1)
                check(result.success && result.iterations > 1 && same && errors > 100, name, detail);
            else
                check(!result.success && result.iterations == 20, name, detail);
        }
    }
}

/* Check the soft-information builder */
static void test_sfb(void)
{
    static uint8_t centre[TKN_MODEL_N];
    static uint8_t reads[6][TKN_MODEL_N];
    static uint8_t junk[TKN_MODEL_N];
    static uint8_t bins[TKN_MODEL_N];
    static uint8_t again[TKN_MODEL_N];
    static uint8_t expect[TKN_MODEL_N];
    static uint8_t decision[TKN_MODEL_N];
    static svBitVecVal blocks[4 * TKN_MODEL_COLS];
    static char bins_dpi[TKN_MODEL_N];
    static char llr_dpi[TKN_MODEL_N];
    static int8_t llr[TKN_MODEL_N];
    static uint64_t beats[TKN_MODEL_SPILL_BEATS];
    static unsigned long long beats_dpi[TKN_MODEL_SPILL_BEATS];
    static const int reset_llr[8] = {1, 3, 7, 11, -1, -3, -7, -11};
    char detail[200] = "";
    uint64_t state = 777;
    int bits[8];
    int flips[8];
    int expect_bits[8] = {0};
    int expect_flips[8] = {0};
    int expect_corrected = 0;
    int ok;

    /* Build random reads; each offset read disagrees with h on some bits */
    for (int n = 0; n < TKN_MODEL_N; n++) {
        int level = 3;
        centre[n] = (uint8_t)(tkn_model_next(&state) >> 63);
        junk[n] = (uint8_t)(tkn_model_next(&state) >> 63);
        for (int r = 0; r < 6; r++) {
            int disagree = (tkn_model_next(&state) >> 60) < 3;
            reads[r][n] = (uint8_t)(centre[n] ^ disagree);
            if (disagree && level > r / 2)
                level = r / 2;
        }
        expect[n] = (uint8_t)(4 * centre[n] + level);
    }
    tkn_model_sfb_start();
    tkn_model_sfb_read_bits(0, centre, 1);
    for (int r = 0; r < 6; r++)
        tkn_model_sfb_read_bits(1 + r / 2, reads[r], 1);
    tkn_model_sfb_bin_values(bins);
    ok = memcmp(bins, expect, TKN_MODEL_N) == 0;
    {
        int seen[8] = {0};
        int all = 1;
        for (int n = 0; n < TKN_MODEL_N; n++)
            seen[bins[n]] = 1;
        for (int b = 0; b < 8; b++)
            all &= seen[b];
        ok &= all;
    }
    check(ok, "sfb_bins", "bins differ from 4*h + level");

    /* Merge the pairs in reverse order and insert malformed reads */
    tkn_model_sfb_start();
    tkn_model_sfb_read_bits(2, junk, 0);
    tkn_model_sfb_read_bits(0, centre, 1);
    for (int r = 5; r >= 0; r--) {
        tkn_model_sfb_read_bits(1 + r / 2, junk, 0);
        tkn_model_sfb_read_bits(1 + r / 2, reads[r], 1);
    }
    tkn_model_sfb_read_bits(0, junk, 0);
    tkn_model_sfb_bin_values(again);
    check(memcmp(again, expect, TKN_MODEL_N) == 0, "sfb_malformed_no_trace",
          "a read that was not delivered intact changed the bins");

    /* Pass the same sequence through the DPI functions */
    tkn_model_sfb_start();
    tkn_model_bits_to_blocks(centre, blocks);
    tkn_model_sfb_read(0, blocks, 1);
    tkn_model_bits_to_blocks(junk, blocks);
    tkn_model_sfb_read(1, blocks, 0);
    for (int r = 0; r < 6; r++) {
        tkn_model_bits_to_blocks(reads[r], blocks);
        tkn_model_sfb_read(1 + r / 2, blocks, 1);
    }
    tkn_model_sfb_bins(bins_dpi);
    ok = 1;
    for (int n = 0; n < TKN_MODEL_N; n++)
        ok &= bins_dpi[n] == (char)expect[n];
    check(ok, "sfb_dpi_bins", "the DPI bins differ from the expected bins");

    /* Convert through the reset table and one with negative zero */
    tkn_model_sfb_llr(0xFDB97531u, llr_dpi);
    tkn_model_sfb_llr_values(0x8F0E7531u, llr);
    ok = 1;
    for (int n = 0; n < TKN_MODEL_N; n++) {
        static const int other[8] = {1, 3, 7, 11, -9, 0, -11, 0};
        ok &= llr_dpi[n] == reset_llr[expect[n]];
        ok &= llr[n] == other[expect[n]];
    }
    for (int b = 0; b < 8; b++)
        ok &= tkn_model_sfb_table_llr(0xFDB97531u, b) == reset_llr[b];
    check(ok, "sfb_llr", "an LLR differs from the table nibble");

    /* Count bits and flips per bin against a random decision */
    for (int n = 0; n < TKN_MODEL_N; n++) {
        decision[n] = (uint8_t)(centre[n] ^ ((tkn_model_next(&state) >> 61) == 0));
        expect_bits[expect[n]]++;
        if (decision[n] != centre[n]) {
            expect_flips[expect[n]]++;
            expect_corrected++;
        }
    }
    tkn_model_bits_to_blocks(decision, blocks);
    ok = tkn_model_sfb_stats(blocks, bits, flips) == expect_corrected;
    for (int b = 0; b < 8; b++)
        ok &= bits[b] == expect_bits[b] && flips[b] == expect_flips[b];
    snprintf(detail, sizeof detail, "corrected %d, bin 7 bits %d flips %d", expect_corrected, bits[7],
             flips[7]);
    check(ok, "sfb_stats", detail);

    /* Place bins in the spill image, including the bin across beats 0 and 1 */
    tkn_model_sfb_spill_beats(beats);
    tkn_model_sfb_spill(beats_dpi);
    ok = memcmp(beats, beats_dpi, sizeof beats) == 0;
    for (int n = 0; n < TKN_MODEL_N; n++) {
        int j = n / TKN_MODEL_Z;
        int k = n % TKN_MODEL_Z;
        int bin = 0;
        for (int t = 0; t < 3; t++) {
            int position = 3 * k + t;
            bin |= (int)((beats[6 * j + position / 64] >> (position % 64)) & 1u) << t;
        }
        ok &= bin == expect[n];
    }
    {
        int n = TKN_MODEL_Z * 7 + 21;
        int bin = expect[n];
        ok &= ((beats[42] >> 63) & 1u) == (uint64_t)(bin & 1) &&
              (beats[43] & 3u) == (uint64_t)(bin >> 1);
        n = TKN_MODEL_Z * 144 + 127;
        ok &= (beats[869] >> 61) == (uint64_t)expect[n];
    }
    check(ok, "sfb_spill", "a bin is not where the spill layout puts it");
}

/*
 * Soft-decode a TLC page codeword that bit flipping cannot correct: the
 * centre read at the default levels and three pairs at 2, 4 and 8 steps.
 */
static void test_soft_tlc(void)
{
    static unsigned short page[TKN_MODEL_PAGE_WORDS];
    static unsigned short words[TKN_MODEL_WORDS];
    static unsigned char sector[TKN_MODEL_SECTOR];
    static uint8_t sent[TKN_MODEL_N];
    static uint8_t raw[TKN_MODEL_N];
    static uint8_t key[TKN_MODEL_N];
    static uint8_t bits[TKN_MODEL_N];
    static uint8_t decision[TKN_MODEL_N];
    static uint8_t info_bits[TKN_MODEL_K];
    static int8_t llr[TKN_MODEL_N];
    static const int deltas[3] = {2, 4, 8};
    const int die = 6;
    const int row = 0x1F000;
    const int ptype = 1;
    const int cw = 2;
    char detail[200];
    tkn_model_lms_t result;
    tkn_model_bf_t bf;
    int counts[8];
    int flips[8];
    int errors;
    int corrected;
    int differ = 0;

    tkn_model_tlc_reset();
    tkn_model_tlc_config(0.0, 0.0, 21);
    tkn_model_tlc_set_rber(6e-3);
    for (int p = 0; p < 3; p++)
        program_page(die, row, p, 6000 + 10 * (unsigned int)p, page);
    tkn_model_make_sector(6000 + 10 * ptype + cw, sector);
    tkn_model_sector_to_info(sector, info_bits);
    tkn_model_encode_bits(info_bits, sent);
    tkn_model_keystream(row, cw, key);

    tkn_model_sfb_start();
    for (int read = 0; read < 7; read++) {
        char offsets[7] = {0};
        int pair = (read + 1) / 2;
        for (int l = 0; l < 7 && read > 0; l++)
            if ((TKN_PAGE_LEVELS_RESET >> (8 * ptype + l)) & 1)
                offsets[l] = (char)(read % 2 ? -deltas[pair - 1] : deltas[pair - 1]);
        errors = tkn_model_tlc_read(die, row, ptype, offsets, cw, words);
        tkn_model_words_to_bits(words, raw);
        for (int n = 0; n < TKN_MODEL_N; n++)
            bits[n] = raw[n] ^ key[n];
        tkn_model_sfb_read_bits(pair, bits, 1);
        if (read == 0)
            tkn_model_bf_decode(bits, decision, &tkn_model_reg[TKN_BF_THR(0) >> 2], &bf);
    }
    tkn_model_sfb_llr_values(TKN_LLR_RESET, llr);
    tkn_model_lms_run(llr, decision, &result);
    corrected = tkn_model_sfb_stat_counts(decision, counts, flips);
    for (int n = 0; n < TKN_MODEL_N; n++)
        differ += tkn_model_sfb_centre()[n] != sent[n];
    snprintf(detail, sizeof detail,
             "%d centre errors, bit flipping kind %d; soft success %d in %d iterations, %d corrected",
             differ, bf.kind, result.success, result.iterations, corrected);
    printf("  %s\n", detail);
    check(bf.kind == TKN_MODEL_BF_FAIL && result.success && memcmp(decision, sent, TKN_MODEL_N) == 0 &&
          corrected == differ && errors >= 0, "soft_tlc_decode", detail);
    tkn_model_tlc_reset();
}

/* Measure the bit-flipping success rate at BSC RBER 1e-3 */
static int bf_rate(int codewords, const uint32_t *table, const char *name, int report_iterations)
{
    static uint8_t cw[TKN_MODEL_N];
    static uint8_t r[TKN_MODEL_N];
    static uint8_t d[TKN_MODEL_N];
    int histogram[9] = {0};
    int successes = 0;
    int wrong = 0;
    uint64_t state = 2024;
    tkn_model_bf_t result;

    for (int i = 0; i < codewords; i++) {
        int errors;
        make_received(&state, 1e-3, cw, r, &errors);
        tkn_model_bf_decode(r, d, table, &result);
        if (result.kind == TKN_MODEL_BF_FAIL) {
            histogram[0]++;
        } else {
            histogram[result.iterations]++;
            if (memcmp(d, cw, TKN_MODEL_N) == 0)
                successes++;
            else
                wrong++;
        }
        if (report_iterations && (i + 1) % 500 == 0) {
            printf("  %s: %d codewords, %d decoded\n", name, i + 1, successes);
            fflush(stdout);
        }
    }
    printf("  %s: %d of %d decoded (%.2f%%), %d failed, %d wrong codewords\n", name, successes,
           codewords, 100.0 * successes / codewords, histogram[0], wrong);
    if (report_iterations) {
        printf("  iterations:");
        for (int k = 1; k <= 8; k++)
            printf(" %d:%d", k, histogram[k]);
        printf("\n");
    }
    fflush(stdout);
    return successes;
}

static void test_bf_rate(int codewords)
{
    static const uint32_t reset_table[8] = {
        0x00130004, 0x00030060, 0x000407FF, 0x000407FF,
        0x000407FF, 0x000407FF, 0x000407FF, 0x000407FF
    };
    static const struct {
        const char *name;
        uint32_t table[8];
    } candidates[] = {
        {"all 4", {0x000407FF, 0x000407FF, 0x000407FF, 0x000407FF,
                   0x000407FF, 0x000407FF, 0x000407FF, 0x000407FF}},
        {"3 up to 8, else 4", {0x00030008, 0x000407FF, 0x000407FF, 0x000407FF,
                               0x000407FF, 0x000407FF, 0x000407FF, 0x000407FF}},
        {"3 up to 48, else 4", {0x00030030, 0x000407FF, 0x000407FF, 0x000407FF,
                                0x000407FF, 0x000407FF, 0x000407FF, 0x000407FF}},
        {"5 above 400, 4 above 24, else 3", {0x00030018, 0x00040190, 0x000507FF, 0x000507FF,
                                             0x000507FF, 0x000507FF, 0x000507FF, 0x000507FF}},
    };
    char detail[160];
    int successes;

    printf("BF success rate at BSC RBER 1e-3 over %d codewords\n", codewords);
    fflush(stdout);
    successes = bf_rate(codewords, reset_table, "reset table", 1);
    for (size_t c = 0; c < sizeof candidates / sizeof candidates[0]; c++)
        bf_rate(codewords, candidates[c].table, candidates[c].name, 0);
    snprintf(detail, sizeof detail, "%.2f%% with the reset table, target 99.5%%",
             100.0 * successes / codewords);
    check(successes * 1000 >= codewords * 995, "bf_rate_1e-3", detail);
}

int main(int argc, char **argv)
{
    int rate_codewords = 0;

    if (argc < 3) {
        fprintf(stderr, "usage: %s CODE_VH KAT_FILE [--bf-rate N]\n", argv[0]);
        printf("0 passed, 1 failed\n");
        return 1;
    }
    if (argc >= 5 && strcmp(argv[3], "--bf-rate") == 0)
        rate_codewords = atoi(argv[4]);

    printf("Loading the code from %s\n", argv[1]);
    fflush(stdout);
    check(tkn_model_init(argv[1]) == 0, "model_init", "the code did not load");
    if (failed) {
        printf("%d passed, %d failed\n", passed, failed);
        return 1;
    }

    if (rate_codewords > 0) {
        test_bf_rate(rate_codewords);
    } else {
        test_structure();
        test_encoder();
        test_scrambler(argv[2]);
        test_crc();
        test_clean_read();
        test_bf();
        test_registers();
        test_erased();
        test_wrappers();
        test_tlc();
        test_lms();
        test_float();
        test_sfb();
        test_soft_tlc();
    }

    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
