/* Layered decoder check-pass case search */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "tkn_model_int.h"
#include "tkn_regs.h"

#define PAIRS 3

static uint8_t codeword[TKN_MODEL_N];
static uint8_t bins[TKN_MODEL_N];

static void usage(const char *program)
{
    fprintf(stderr, "usage: %s CODE_VH --outcome pass|fail [--sigma S] [--first SEED] "
            "[--tries N] [--table WORD] [--steps D1 D2 D3]\n", program);
}

/* Encode the sector of a seed and keep the codeword before scrambling */
static void make_codeword(unsigned int seed)
{
    static unsigned char sector[TKN_MODEL_SECTOR];
    static uint8_t info[TKN_MODEL_K];

    tkn_model_make_sector(seed, sector);
    tkn_model_sector_to_info(sector, info);
    tkn_model_encode_bits(info, codeword);
}

/*
 * Send BPSK of amplitude 1 through Gaussian noise and quantize as the soft
 * reads do: the centre at 0 gives h, and pair k disagrees with h wherever
 * |y| is below step k. Each bin is kept relative to the codeword, the error
 * in bit 2 and the level in bits 1 and 0.
 */
static void make_bins(unsigned int seed, double sigma, const double *steps)
{
    uint64_t key = tkn_model_mix(0x15D0000000000000ull ^ seed);

    for (int n = 0; n < TKN_MODEL_N; n++) {
        double y = (codeword[n] ? -1.0 : 1.0) + sigma * tkn_model_gauss_hash(key + (uint64_t)n);
        double magnitude = fabs(y);
        int h = y < 0.0;
        int level = PAIRS;
        for (int k = PAIRS - 1; k >= 0; k--)
            if (magnitude < steps[k])
                level = k;
        bins[n] = (uint8_t)(4 * (h ^ codeword[n]) + level);
    }
}

/*
 * Merge the reads that these bins imply and convert them through the table:
 * pair k disagrees with h wherever the level is below k
 */
static void bins_to_llr(uint32_t table_word, int8_t *llr)
{
    static uint8_t bits[TKN_MODEL_N];

    tkn_model_sfb_start();
    for (int n = 0; n < TKN_MODEL_N; n++)
        bits[n] = codeword[n] ^ (bins[n] >> 2);
    tkn_model_sfb_read_bits(0, bits, 1);
    for (int pair = 1; pair <= PAIRS; pair++) {
        for (int n = 0; n < TKN_MODEL_N; n++)
            bits[n] = codeword[n] ^ (bins[n] >> 2) ^ ((bins[n] & 3) < pair);
        tkn_model_sfb_read_bits(pair, bits, 1);
    }
    tkn_model_sfb_llr_values(table_word, llr);
}

static void write_case(const char *code_path, unsigned int seed, uint32_t table_word,
                       const tkn_model_lms_t *result, int argc, char **argv)
{
    int errors = 0;

    for (int n = 0; n < TKN_MODEL_N; n++)
        errors += bins[n] >> 2;
    printf("# Soft decode that %s at the check pass after iteration %d\n",
           result->success ? "succeeds" : "still fails", TKN_MODEL_LMS_ITERATIONS);
    printf("# Made by lsd_case_search (dv/model/lsd_case_search.c, make lsd-case-search) with:");
    for (int i = 1; i < argc; i++)
        printf(" %s", argv[i]);
    printf("\n# Bins are relative to the codeword: digit k of column line j is bit 128j+k,\n"
           "# with the hard-decision error in bit 2 and the level in bits 1 and 0\n");
    printf("code %s\n", code_path);
    printf("sector %u\n", seed);
    printf("table %08X\n", table_word);
    printf("outcome %d %d %d\n", result->success, result->iterations, result->weight);
    printf("errors %d\n", errors);
    for (int j = 0; j < TKN_MODEL_COLS; j++) {
        for (int k = 0; k < TKN_MODEL_Z; k++)
            putchar("01234567"[bins[TKN_MODEL_Z * j + k]]);
        putchar('\n');
    }
}

int main(int argc, char **argv)
{
    static int8_t llr[TKN_MODEL_N];
    static uint8_t decision[TKN_MODEL_N];
    const char *code_path = NULL;
    int want = -1;
    double sigma = 0.48;
    unsigned int first = 1;
    long tries = 2000;
    uint32_t table_word = TKN_LLR_RESET;
    double steps[PAIRS] = {0.08, 0.16, 0.32};
    long successes = 0;
    long late = 0;

    for (int i = 1; i < argc; i++) {
        if (strcmp(argv[i], "--outcome") == 0 && i + 1 < argc) {
            i++;
            want = strcmp(argv[i], "pass") == 0 ? 1 : strcmp(argv[i], "fail") == 0 ? 0 : -1;
        } else if (strcmp(argv[i], "--sigma") == 0 && i + 1 < argc) {
            sigma = atof(argv[++i]);
        } else if (strcmp(argv[i], "--first") == 0 && i + 1 < argc) {
            first = (unsigned int)strtoul(argv[++i], NULL, 0);
        } else if (strcmp(argv[i], "--tries") == 0 && i + 1 < argc) {
            tries = atol(argv[++i]);
        } else if (strcmp(argv[i], "--table") == 0 && i + 1 < argc) {
            table_word = (uint32_t)strtoul(argv[++i], NULL, 16);
        } else if (strcmp(argv[i], "--steps") == 0 && i + PAIRS < argc) {
            for (int k = 0; k < PAIRS; k++)
                steps[k] = atof(argv[++i]);
        } else if (!code_path && argv[i][0] != '-') {
            code_path = argv[i];
        } else {
            usage(argv[0]);
            return 2;
        }
    }
    if (!code_path || want < 0) {
        usage(argv[0]);
        return 2;
    }
    if (tkn_model_init(code_path) != 0) {
        fprintf(stderr, "lsd_case_search: the code did not load from %s\n", code_path);
        return 2;
    }
    tkn_model_lms_ready();

    /* Try seeds in turn until a decode ends at the check pass as wanted */
    for (long t = 0; t < tries; t++) {
        unsigned int seed = first + (unsigned int)t;
        tkn_model_lms_t result;
        make_codeword(seed);
        make_bins(seed, sigma, steps);
        bins_to_llr(table_word, llr);
        tkn_model_lms_run(llr, decision, &result);
        successes += result.success;
        late += result.success && result.iterations >= 15;
        if ((t + 1) % 50 == 0)
            fprintf(stderr, "lsd_case_search: %ld tried, %ld successes, %ld of them in iteration 15 or later\n",
                    t + 1, successes, late);
        if (result.final_check && result.success == want) {
            fprintf(stderr, "lsd_case_search: seed %u ends at the check pass, success %d, weight %d\n",
                    seed, result.success, result.weight);
            write_case(code_path, seed, table_word, &result, argc, argv);
            return 0;
        }
    }
    fprintf(stderr, "lsd_case_search: no case in %ld tries\n", tries);
    return 1;
}
