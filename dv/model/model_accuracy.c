/* Takin-ECC soft decoding accuracy */

#define _POSIX_C_SOURCE 200809L

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
#include <unistd.h>
#include "tkn_model_int.h"
#include "tkn_regs.h"

#define PAGE_TYPES      3
#define LEVELS          7
#define BINS            8
#define PAIRS           3
#define ROW_CODEWORDS   (PAGE_TYPES * TKN_MODEL_PAGE_CWS)
#define DIE             0
#define ROW_BASE        0x010000
#define SEED_CALIBRATE  0x0CA1u
#define SEED_SEARCH     0x05EAu
#define SEED_FINAL      0x0F1Au
#define TARGET_FER      0.01
#define FIXED_LIMIT     0.02
#define VALLEY_LOW      (-90)
#define VALLEY_HIGH     30
#define MAX_WORKERS     64
#define TABLE_TOP       11.0

enum { DEC_FLOAT_MS, DEC_FIXED, DEC_FIXED_RESET, DEC_FLOAT_SP, DECODERS };

static const char *const decoder_names[DECODERS] = {
    "float scaled min-sum", "fixed point, channel table", "fixed point, reset table",
    "float sum-product"
};

/* Channel point: retention, centre sets and the bin LLRs of each page type */
typedef struct {
    double rber_target;
    double retention;
    signed char centre[PAGE_TYPES][LEVELS];
    double llr[PAGE_TYPES][BINS];
    uint32_t table[PAGE_TYPES];
} point_t;

/* Counts of one job, summed over the workers */
typedef struct {
    long codewords;
    long bits;
    long errors;
    long page_bits[PAGE_TYPES];
    long page_errors[PAGE_TYPES];
    long bin_bits[PAGE_TYPES][BINS][2];
    long fail[DECODERS];
    long wrong[DECODERS];
    long iterations[DECODERS];
} tally_t;

static int workers = 1;
static int soft_deltas[PAIRS];

static int page_level_used(int ptype, int level)
{
    return (int)((TKN_PAGE_LEVELS_RESET >> (8 * ptype + level)) & 1u);
}

/* Place each level of the page type at the bottom of its valley */
static void valley_centres(point_t *point)
{
    tkn_model_tlc_config(point->retention, 0.0, 1);
    for (int p = 0; p < PAGE_TYPES; p++) {
        char offsets[LEVELS] = {0};
        for (int pass = 0; pass < 2; pass++) {
            for (int l = 0; l < LEVELS; l++) {
                double best = 2.0;
                int where = 0;
                if (!page_level_used(p, l))
                    continue;
                for (int o = VALLEY_LOW; o <= VALLEY_HIGH; o++) {
                    double rber;
                    offsets[l] = (char)o;
                    rber = tkn_model_tlc_expected_rber(p, offsets);
                    if (rber < best) {
                        best = rber;
                        where = o;
                    }
                }
                offsets[l] = (char)where;
            }
        }
        memcpy(point->centre[p], offsets, LEVELS);
    }
}

static double valley_rber(point_t *point)
{
    double sum = 0.0;

    valley_centres(point);
    for (int p = 0; p < PAGE_TYPES; p++)
        sum += tkn_model_tlc_expected_rber(p, (const char *)point->centre[p]);
    return sum / PAGE_TYPES;
}

/* Find the retention whose valley-centred reads have the target RBER */
static void set_point(point_t *point, double rber)
{
    double low = 0.0;
    double high = 20.0;

    point->rber_target = rber;
    for (int step = 0; step < 40; step++) {
        point->retention = 0.5 * (low + high);
        if (valley_rber(point) < rber)
            low = point->retention;
        else
            high = point->retention;
    }
    point->retention = 0.5 * (low + high);
    valley_centres(point);
}

/*
 * Program the three TLC pages of one row with random sectors and return
 * the sent codeword bits, page type major.
 */
static void program_row(const point_t *point, unsigned int seed, int row, uint8_t *sent)
{
    static unsigned short page[TKN_MODEL_PAGE_WORDS];
    static unsigned char sector[TKN_MODEL_SECTOR];
    static uint8_t info[TKN_MODEL_K];

    tkn_model_tlc_reset();
    tkn_model_tlc_config(point->retention, 0.0, seed);
    for (int p = 0; p < PAGE_TYPES; p++) {
        for (int cw = 0; cw < TKN_MODEL_PAGE_CWS; cw++) {
            unsigned int sector_seed = seed * 97u + (unsigned int)(p * TKN_MODEL_PAGE_CWS + cw);
            tkn_model_make_sector(sector_seed, sector);
            tkn_model_sector_to_info(sector, info);
            tkn_model_encode_bits(info, sent + (size_t)(p * TKN_MODEL_PAGE_CWS + cw) * TKN_MODEL_N);
            tkn_model_encode(sector, row, cw, page + cw * TKN_MODEL_WORDS);
        }
        tkn_model_tlc_program(DIE, row, p, page);
    }
}

/* Read the centre and the three pairs into the soft builder */
static void soft_reads(const point_t *point, int row, int ptype, int cw, uint8_t *centre)
{
    static unsigned short words[TKN_MODEL_WORDS];
    static uint8_t raw[TKN_MODEL_N];
    static uint8_t key[TKN_MODEL_N];
    static uint8_t bits[TKN_MODEL_N];

    tkn_model_keystream(row, cw, key);
    tkn_model_sfb_start();
    for (int read = 0; read < 1 + 2 * PAIRS; read++) {
        char offsets[LEVELS] = {0};
        int pair = (read + 1) / 2;
        for (int l = 0; l < LEVELS; l++) {
            int offset = point->centre[ptype][l];
            if (!page_level_used(ptype, l))
                continue;
            if (pair > 0)
                offset += read % 2 ? -soft_deltas[pair - 1] : soft_deltas[pair - 1];
            offsets[l] = (char)(offset < -128 ? -128 : offset > 127 ? 127 : offset);
        }
        tkn_model_tlc_read(DIE, row, ptype, offsets, cw, words);
        tkn_model_words_to_bits(words, raw);
        for (int n = 0; n < TKN_MODEL_N; n++)
            bits[n] = raw[n] ^ key[n];
        tkn_model_sfb_read_bits(pair, bits, 1);
        if (read == 0)
            memcpy(centre, bits, TKN_MODEL_N);
    }
}

static void note_decode(tally_t *tally, int decoder, int success, int iterations,
                        const uint8_t *decision, const uint8_t *sent)
{
    int wrong = success && memcmp(decision, sent, TKN_MODEL_N) != 0;

    tally->fail[decoder] += !success || wrong;
    tally->wrong[decoder] += wrong;
    tally->iterations[decoder] += iterations;
}

/* Run the codewords of one row through the channel and the chosen decoders */
static void run_row(const point_t *point, unsigned int seed_base, int index, long first,
                    long codewords, unsigned int decoders, tally_t *tally)
{
    static uint8_t sent[ROW_CODEWORDS * TKN_MODEL_N];
    static uint8_t centre[TKN_MODEL_N];
    static uint8_t bins[TKN_MODEL_N];
    static uint8_t decision[TKN_MODEL_N];
    static int8_t llr_fixed[TKN_MODEL_N];
    static double llr_float[TKN_MODEL_N];
    int row = ROW_BASE + index;

    program_row(point, seed_base + (unsigned int)index, row, sent);
    for (int c = 0; c < ROW_CODEWORDS && first + c < codewords; c++) {
        int ptype = c / TKN_MODEL_PAGE_CWS;
        int cw = c % TKN_MODEL_PAGE_CWS;
        const uint8_t *truth = sent + (size_t)c * TKN_MODEL_N;
        tkn_model_lms_t fixed;
        tkn_model_float_t real;
        int errors = 0;

        soft_reads(point, row, ptype, cw, centre);
        tkn_model_sfb_bin_values(bins);
        for (int n = 0; n < TKN_MODEL_N; n++) {
            errors += centre[n] != truth[n];
            tally->bin_bits[ptype][bins[n]][truth[n]]++;
            llr_float[n] = point->llr[ptype][bins[n]];
        }
        tally->codewords++;
        tally->bits += TKN_MODEL_N;
        tally->errors += errors;
        tally->page_bits[ptype] += TKN_MODEL_N;
        tally->page_errors[ptype] += errors;

        if (decoders & (1u << DEC_FLOAT_MS)) {
            tkn_model_float_decode(TKN_MODEL_FLOAT_MS, llr_float, decision, &real);
            note_decode(tally, DEC_FLOAT_MS, real.success, real.iterations, decision, truth);
        }
        if (decoders & (1u << DEC_FLOAT_SP)) {
            tkn_model_float_decode(TKN_MODEL_FLOAT_SP, llr_float, decision, &real);
            note_decode(tally, DEC_FLOAT_SP, real.success, real.iterations, decision, truth);
        }
        if (decoders & (1u << DEC_FIXED)) {
            tkn_model_sfb_llr_values(point->table[ptype], llr_fixed);
            tkn_model_lms_run(llr_fixed, decision, &fixed);
            note_decode(tally, DEC_FIXED, fixed.success, fixed.iterations, decision, truth);
        }
        if (decoders & (1u << DEC_FIXED_RESET)) {
            tkn_model_sfb_llr_values(TKN_LLR_RESET, llr_fixed);
            tkn_model_lms_run(llr_fixed, decision, &fixed);
            note_decode(tally, DEC_FIXED_RESET, fixed.success, fixed.iterations, decision, truth);
        }
    }
}

static void tally_add(tally_t *sum, const tally_t *part)
{
    const long *from = (const long *)part;
    long *to = (long *)sum;

    for (size_t i = 0; i < sizeof *sum / sizeof(long); i++)
        to[i] += from[i];
}

/* Share the rows of a job among forked workers and sum their counts */
static void run_job(const point_t *point, unsigned int seed_base, long codewords,
                    unsigned int decoders, tally_t *total)
{
    int rows = (int)((codewords + ROW_CODEWORDS - 1) / ROW_CODEWORDS);
    int pipes[MAX_WORKERS][2];
    pid_t pids[MAX_WORKERS];
    int count = workers < rows ? workers : rows;

    memset(total, 0, sizeof *total);
    fflush(stdout);
    for (int w = 0; w < count; w++) {
        if (pipe(pipes[w]) != 0) {
            perror("pipe");
            exit(1);
        }
        pids[w] = fork();
        if (pids[w] < 0) {
            perror("fork");
            exit(1);
        }
        if (pids[w] == 0) {
            tally_t part;
            memset(&part, 0, sizeof part);
            close(pipes[w][0]);
            for (int i = w; i < rows; i += count) {
                run_row(point, seed_base, i, (long)i * ROW_CODEWORDS, codewords, decoders, &part);
                if (w == 0 && rows > 100 && (i / count) % 25 == 24) {
                    printf("    about %ld of %ld codewords\n",
                           (long)(i + 1) * ROW_CODEWORDS, codewords);
                    fflush(stdout);
                }
            }
            if (write(pipes[w][1], &part, sizeof part) != (ssize_t)sizeof part)
                _exit(1);
            _exit(0);
        }
        close(pipes[w][1]);
    }
    for (int w = 0; w < count; w++) {
        tally_t part;
        int status;
        ssize_t got = read(pipes[w][0], &part, sizeof part);
        close(pipes[w][0]);
        waitpid(pids[w], &status, 0);
        if (got != (ssize_t)sizeof part || !WIFEXITED(status) || WEXITSTATUS(status) != 0) {
            fprintf(stderr, "accuracy: worker %d failed\n", w);
            exit(1);
        }
        tally_add(total, &part);
    }
}

/*
 * Calibrate the bins of each page type on codewords apart from the decoded
 * ones: LLR = ln(P(bin | 0) / P(bin | 1)) for the float decoders. The fixed
 * point table scales them so that the largest is 11 and takes for each bin
 * the nonzero entry whose converted magnitude is nearest.
 */
static void calibrate(point_t *point, long codewords)
{
    tally_t tally;

    for (int p = 0; p < PAGE_TYPES; p++)
        for (int b = 0; b < BINS; b++)
            point->llr[p][b] = 0.0;
    run_job(point, SEED_CALIBRATE, codewords, 0, &tally);
    for (int p = 0; p < PAGE_TYPES; p++) {
        double largest = 0.0;
        double zeros = 0.0;
        double ones = 0.0;
        uint32_t table = 0;
        for (int b = 0; b < BINS; b++) {
            zeros += (double)tally.bin_bits[p][b][0];
            ones += (double)tally.bin_bits[p][b][1];
        }
        for (int b = 0; b < BINS; b++) {
            double given_zero = ((double)tally.bin_bits[p][b][0] + 0.5) / (zeros + 4.0);
            double given_one = ((double)tally.bin_bits[p][b][1] + 0.5) / (ones + 4.0);
            point->llr[p][b] = log(given_zero / given_one);
            if (fabs(point->llr[p][b]) > largest)
                largest = fabs(point->llr[p][b]);
        }
        for (int b = 0; b < BINS; b++) {
            double target = fabs(point->llr[p][b]) * TABLE_TOP / largest;
            int entry = 1;
            for (int e = 2; e <= 7; e++)
                if (fabs(tkn_model_sfb_table_llr((uint32_t)e, 0) - target) <
                    fabs(tkn_model_sfb_table_llr((uint32_t)entry, 0) - target))
                    entry = e;
            table |= (uint32_t)((point->llr[p][b] < 0 ? 8 : 0) | entry) << (4 * b);
        }
        point->table[p] = table;
    }
}

static void print_point(const point_t *point)
{
    static const char *const names[PAGE_TYPES] = {"lower", "middle", "upper"};

    printf("  retention %.4f\n", point->retention);
    for (int p = 0; p < PAGE_TYPES; p++) {
        printf("  %-6s page: centre offsets", names[p]);
        for (int l = 0; l < LEVELS; l++)
            if (page_level_used(p, l))
                printf(" L%d %+d", l + 1, point->centre[p][l]);
        printf("; bin LLRs");
        for (int b = 0; b < BINS; b++)
            printf(" %+.2f", point->llr[p][b]);
        printf("; table 0x%08X\n", point->table[p]);
    }
}

/* Calibrate and decode with float scaled min-sum only */
static double search_fer(point_t *point, long codewords, long calibration)
{
    tally_t tally;

    calibrate(point, calibration);
    run_job(point, SEED_SEARCH, codewords, 1u << DEC_FLOAT_MS, &tally);
    printf("  RBER %.4e (target %.4e): float scaled min-sum fails %ld of %ld\n",
           (double)tally.errors / (double)tally.bits, point->rber_target,
           tally.fail[DEC_FLOAT_MS], tally.codewords);
    fflush(stdout);
    return (double)tally.fail[DEC_FLOAT_MS] / (double)tally.codewords;
}

int main(int argc, char **argv)
{
    long final_codewords = 20000;
    long search_codewords = 2400;
    long calibration = 480;
    int steps = 8;
    double low = 5e-3;
    double high = 2e-2;
    int do_sum_product = 1;
    double fixed_rber = 0.0;
    const char *code_path = NULL;
    point_t point;
    tally_t tally;
    long limit;
    int ok;

    workers = (int)sysconf(_SC_NPROCESSORS_ONLN);
    for (int i = 1; i < argc; i++) {
        if (strcmp(argv[i], "--codewords") == 0 && i + 1 < argc)
            final_codewords = atol(argv[++i]);
        else if (strcmp(argv[i], "--search-codewords") == 0 && i + 1 < argc)
            search_codewords = atol(argv[++i]);
        else if (strcmp(argv[i], "--calibration") == 0 && i + 1 < argc)
            calibration = atol(argv[++i]);
        else if (strcmp(argv[i], "--steps") == 0 && i + 1 < argc)
            steps = atoi(argv[++i]);
        else if (strcmp(argv[i], "--bracket") == 0 && i + 2 < argc) {
            low = atof(argv[++i]);
            high = atof(argv[++i]);
        } else if (strcmp(argv[i], "--jobs") == 0 && i + 1 < argc)
            workers = atoi(argv[++i]);
        else if (strcmp(argv[i], "--rber") == 0 && i + 1 < argc)
            fixed_rber = atof(argv[++i]);
        else if (strcmp(argv[i], "--no-sum-product") == 0)
            do_sum_product = 0;
        else if (!code_path)
            code_path = argv[i];
        else {
            fprintf(stderr, "usage: %s CODE_VH [--codewords N] [--search-codewords N] "
                    "[--calibration N] [--steps N] [--bracket LOW HIGH] [--rber RBER] [--jobs N] "
                    "[--no-sum-product]\n", argv[0]);
            printf("0 passed, 1 failed\n");
            return 1;
        }
    }
    if (!code_path || final_codewords <= 0 || search_codewords <= 0 || calibration <= 0 ||
        !(low > 0.0 && high > low)) {
        fprintf(stderr, "accuracy: missing code file or bad sizes\n");
        printf("0 passed, 1 failed\n");
        return 1;
    }
    workers = workers < 1 ? 1 : workers > MAX_WORKERS ? MAX_WORKERS : workers;
    for (int k = 0; k < PAIRS; k++)
        soft_deltas[k] = (int)((TKN_SOFT_DELTA_RESET >> (8 * k)) & 0xFFu);

    if (tkn_model_init(code_path) != 0) {
        printf("FAIL accuracy: the code did not load\n0 passed, 1 failed\n");
        return 1;
    }
    tkn_model_lms_ready();

    printf("Soft decoding accuracy, %d workers\n", workers);
    printf("Bins: TLC cell model (eight Gaussian threshold states, drift by retention, dose 0),\n"
           "  codewords of the lower, middle and upper pages in equal numbers; the centre read\n"
           "  sits at the valley of each level the page type uses, then pairs at C - D and C + D\n"
           "  for D = %d, %d and %d steps of %.0f mV (SOFT_DELTA reset) on the same levels;\n"
           "  bin = 4*h + level as the soft-information builder makes it. Bin LLRs come from\n"
           "  %ld calibration codewords apart from the decoded ones.\n",
           soft_deltas[0], soft_deltas[1], soft_deltas[2], TKN_MODEL_DAC_STEP_MV, calibration);
    printf("Decoders: layered, layer order of the code include, at most 20 iterations;\n"
           "  float decoders stop on a zero syndrome after an iteration, fixed point as specified.\n"
           "  The channel table scales the bin LLRs so that the largest is 11 and picks the\n"
           "  nonzero entry of nearest converted magnitude; the reset table is 0x%08X.\n",
           TKN_LLR_RESET);
    printf("Search: bisection of the RBER on %ld codewords for a float scaled min-sum\n"
           "  failure rate of %.0f%%, %d steps from [%.2e, %.2e]\n",
           search_codewords, 100.0 * TARGET_FER, steps, low, high);
    fflush(stdout);

    /* Bracket the target and bisect in log RBER */
    if (fixed_rber > 0.0) {
        low = fixed_rber;
        high = fixed_rber;
        goto final;
    }
    set_point(&point, low);
    if (search_fer(&point, search_codewords, calibration) > TARGET_FER) {
        printf("FAIL accuracy: the failure rate at the low end of the bracket is above %.0f%%\n",
               100.0 * TARGET_FER);
        printf("0 passed, 1 failed\n");
        return 1;
    }
    set_point(&point, high);
    if (search_fer(&point, search_codewords, calibration) <= TARGET_FER) {
        printf("FAIL accuracy: the failure rate at the high end of the bracket is not above %.0f%%\n",
               100.0 * TARGET_FER);
        printf("0 passed, 1 failed\n");
        return 1;
    }
    for (int step = 0; step < steps; step++) {
        double middle = sqrt(low * high);
        set_point(&point, middle);
        if (search_fer(&point, search_codewords, calibration) > TARGET_FER)
            high = middle;
        else
            low = middle;
    }

    /* Decode the final codewords with every decoder at the found point */
final:
    set_point(&point, sqrt(low * high));
    calibrate(&point, calibration);
    printf("Final run at target RBER %.4e on %ld codewords\n", point.rber_target, final_codewords);
    print_point(&point);
    fflush(stdout);
    run_job(&point, SEED_FINAL, final_codewords,
            (1u << DEC_FLOAT_MS) | (1u << DEC_FIXED) | (1u << DEC_FIXED_RESET) |
            (do_sum_product ? 1u << DEC_FLOAT_SP : 0u), &tally);

    printf("Measured RBER of the centre reads: %.4e (lower %.3e, middle %.3e, upper %.3e)\n",
           (double)tally.errors / (double)tally.bits,
           (double)tally.page_errors[0] / (double)tally.page_bits[0],
           (double)tally.page_errors[1] / (double)tally.page_bits[1],
           (double)tally.page_errors[2] / (double)tally.page_bits[2]);
    for (int d = 0; d < DECODERS; d++) {
        if (d == DEC_FLOAT_SP && !do_sum_product)
            continue;
        printf("  %-28s fails %5ld of %ld (%.3f%%), %ld of them wrong codewords, "
               "%.2f iterations on average\n", decoder_names[d], tally.fail[d], tally.codewords,
               100.0 * (double)tally.fail[d] / (double)tally.codewords, tally.wrong[d],
               (double)tally.iterations[d] / (double)tally.codewords);
    }

    limit = (long)floor(FIXED_LIMIT * (double)tally.codewords);
    ok = tally.fail[DEC_FIXED] <= limit;
    printf("%s accuracy: fixed point fails %ld, at most %ld allowed (%.0f%%), float scaled "
           "min-sum %ld\n", ok ? "PASS" : "FAIL", tally.fail[DEC_FIXED], limit,
           100.0 * FIXED_LIMIT, tally.fail[DEC_FLOAT_MS]);
    printf("%d passed, %d failed\n", ok ? 1 : 0, ok ? 0 : 1);
    return ok ? 0 : 1;
}
