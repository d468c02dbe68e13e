/* Takin-ECC model TLC cell array */

#include <math.h>
#include <stdlib.h>
#include <string.h>
#include "tkn_model_int.h"

#define TLC_STATES      8
#define TLC_LEVELS      7
#define TLC_PTYPES      4
#define TLC_PTYPE_SLC   3
#define TLC_CELLS       (TKN_MODEL_PAGE_CWS * TKN_MODEL_N)
#define TLC_SLC_STATE   4
#define TLC_MAX_RETENTION 20.0
#define SQRT2           1.4142135623730951

/* Threshold states at zero drift, in mV */
static const double tlc_mean0[TLC_STATES] = {
    -1200.0, 600.0, 1200.0, 1800.0, 2400.0, 3000.0, 3600.0, 4200.0
};
static const double tlc_sigma0[TLC_STATES] = {
    250.0, 70.0, 70.0, 70.0, 70.0, 70.0, 70.0, 70.0
};

/* Default read levels, in mV */
static const double tlc_level0[TLC_LEVELS] = {
    300.0, 900.0, 1500.0, 2100.0, 2700.0, 3300.0, 3900.0
};

/* Levels sensed by each page type, bit l - 1 for level l */
static const uint8_t tlc_page_levels[TLC_PTYPES] = {0x11, 0x2A, 0x44, 0x08};

/*
 * Gray mapping of states to page bits (lower in bit 0, middle in bit 1,
 * upper in bit 2). Neighbouring states differ in the page read at the
 * level between them.
 */
static const uint8_t tlc_gray[TLC_STATES] = {7, 6, 4, 0, 2, 3, 1, 5};

/* Drift per unit of retention and per krad of dose */
#define RET_SHIFT_MV        100.0
#define RET_WIDEN           0.10
#define RET_ERASED_SHIFT_MV 20.0
#define DOSE_SHIFT_MV       1.0
#define DOSE_WIDEN          0.002
#define DOSE_ERASED_SHIFT_MV 1.5
#define READ_NOISE_MV       6.0

typedef struct {
    int used;
    int die;
    int row;
    uint8_t *state;
} tlc_wordline_t;

static struct {
    int configured;
    double retention;
    double dose;
    uint64_t seed;
    uint64_t reads;
    double mean[TLC_STATES];
    double sigma[TLC_STATES];
    tlc_wordline_t *lines;
    int capacity;
    int count;
} tlc = {0, 0.0, 0.0, 1, 0, {0}, {0}, NULL, 0, 0};

static void tlc_update_states(void)
{
    double widen = 1.0 + RET_WIDEN * tlc.retention + DOSE_WIDEN * tlc.dose;

    tlc.mean[0] = tlc_mean0[0] + RET_ERASED_SHIFT_MV * tlc.retention +
                  DOSE_ERASED_SHIFT_MV * tlc.dose;
    tlc.configured = 1;
    tlc.sigma[0] = tlc_sigma0[0] * widen;
    for (int s = 1; s < TLC_STATES; s++) {
        double charge = tlc_mean0[s] / tlc_mean0[TLC_STATES - 1];
        tlc.mean[s] = tlc_mean0[s] -
                      charge * (RET_SHIFT_MV * tlc.retention + DOSE_SHIFT_MV * tlc.dose);
        tlc.sigma[s] = tlc_sigma0[s] * widen;
    }
}

void tkn_model_tlc_config(double retention, double dose, unsigned int seed)
{
    tlc.retention = retention < 0.0 ? 0.0 : retention;
    tlc.dose = dose < 0.0 ? 0.0 : dose;
    tlc.seed = seed;
    tlc.reads = 0;
    tlc_update_states();
}

void tkn_model_tlc_reset(void)
{
    for (int i = 0; i < tlc.capacity; i++)
        free(tlc.lines[i].state);
    free(tlc.lines);
    tlc.lines = NULL;
    tlc.capacity = 0;
    tlc.count = 0;
    tlc.reads = 0;
}

static unsigned int line_hash(int die, int row)
{
    return (unsigned int)tkn_model_mix(((uint64_t)(unsigned int)die << 32) |
                                       (unsigned int)row);
}

static tlc_wordline_t *line_find(int die, int row)
{
    if (tlc.capacity == 0)
        return NULL;
    for (unsigned int i = line_hash(die, row);; i++) {
        tlc_wordline_t *line = &tlc.lines[i & (unsigned int)(tlc.capacity - 1)];
        if (!line->used)
            return NULL;
        if (line->die == die && line->row == row)
            return line;
    }
}

static tlc_wordline_t *line_insert(tlc_wordline_t entry)
{
    for (unsigned int i = line_hash(entry.die, entry.row);; i++) {
        tlc_wordline_t *line = &tlc.lines[i & (unsigned int)(tlc.capacity - 1)];
        if (!line->used) {
            *line = entry;
            return line;
        }
    }
}

static void tlc_ready(void)
{
    if (!tlc.configured)
        tlc_update_states();
}

/* Find or create a wordline, all cells erased */
static tlc_wordline_t *line_get(int die, int row)
{
    tlc_wordline_t *line = line_find(die, row);
    tlc_wordline_t entry;

    if (line)
        return line;

    /* Grow the table at half load */
    if (2 * (tlc.count + 1) > tlc.capacity) {
        tlc_wordline_t *old = tlc.lines;
        int old_capacity = tlc.capacity;
        tlc.capacity = old_capacity ? 2 * old_capacity : 64;
        tlc.lines = (tlc_wordline_t *)calloc((size_t)tlc.capacity, sizeof *tlc.lines);
        if (!tlc.lines)
            abort();
        for (int i = 0; i < old_capacity; i++)
            if (old[i].used)
                line_insert(old[i]);
        free(old);
    }

    entry.used = 1;
    entry.die = die;
    entry.row = row;
    entry.state = (uint8_t *)calloc(TLC_CELLS, 1);
    if (!entry.state)
        abort();
    tlc.count++;
    return line_insert(entry);
}

void tkn_model_tlc_program(int die, int row, int ptype,
                           const unsigned short *words)
{
    static uint8_t to_state[TLC_STATES];
    tlc_wordline_t *line = line_get(die, row);
    int page = ptype & 3;

    for (int s = 0; s < TLC_STATES; s++)
        to_state[tlc_gray[s]] = (uint8_t)s;

    for (int c = 0; c < TLC_CELLS; c++) {
        int bit = (words[c / 16] >> (c % 16)) & 1;
        if (page == TLC_PTYPE_SLC) {
            line->state[c] = (uint8_t)(bit ? 0 : TLC_SLC_STATE);
        } else {
            int bits = tlc_gray[line->state[c]];
            bits = (bits & ~(1 << page)) | (bit << page);
            line->state[c] = to_state[bits];
        }
    }
}

/* Sense a voltage against the page type's levels */
static int sense(double voltage, int ptype, const double *levels)
{
    int above = 0;

    for (int l = 0; l < TLC_LEVELS; l++)
        if ((tlc_page_levels[ptype] >> l) & 1)
            above += voltage >= levels[l];
    return 1 ^ (above & 1);
}

static int ideal_bit(int state, int ptype)
{
    int above = 0;

    for (int l = 0; l < TLC_LEVELS; l++)
        if ((tlc_page_levels[ptype] >> l) & 1)
            above += l + 1 <= state;
    return 1 ^ (above & 1);
}

static void read_levels(const char *offsets, double *levels)
{
    for (int l = 0; l < TLC_LEVELS; l++)
        levels[l] = tlc_level0[l] + TKN_MODEL_DAC_STEP_MV * (double)(signed char)offsets[l];
}

/* Sense one codeword and count the bits that differ from the programmed page */
static int read_codeword(int die, int row, int ptype, const double *levels,
                         int cw, uint8_t *bits)
{
    const tlc_wordline_t *line = line_find(die, row);
    uint64_t cell_key = tkn_model_mix(tlc.seed ^ ((uint64_t)(unsigned int)die << 56) ^
                                      ((uint64_t)(unsigned int)row << 24));
    uint64_t read_key = tkn_model_mix(tlc.seed ^ 0x7EAD000000000000ull ^ tlc.reads);
    int errors = 0;

    tlc_ready();
    tlc.reads++;
    for (int n = 0; n < TKN_MODEL_N; n++) {
        int c = cw * TKN_MODEL_N + n;
        int state = line ? line->state[c] : 0;
        double voltage = tlc.mean[state] +
                         tlc.sigma[state] * tkn_model_gauss_hash(cell_key + (uint64_t)c) +
                         READ_NOISE_MV * tkn_model_gauss_hash(read_key + (uint64_t)c);
        bits[n] = (uint8_t)sense(voltage, ptype, levels);
        errors += bits[n] != ideal_bit(state, ptype);
    }
    return errors;
}

int tkn_model_tlc_read(int die, int row, int ptype, const char *offsets,
                       int cw, unsigned short *words)
{
    static uint8_t bits[TKN_MODEL_N];
    double levels[TLC_LEVELS];
    int errors;

    if (cw < 0 || cw >= TKN_MODEL_PAGE_CWS || ptype < 0 || ptype >= TLC_PTYPES)
        return -1;
    read_levels(offsets, levels);
    errors = read_codeword(die, row, ptype, levels, cw, bits);
    tkn_model_bits_to_words(bits, words);
    return errors;
}

double tkn_model_tlc_rber(int die, int row, int ptype, const char *offsets)
{
    static uint8_t bits[TKN_MODEL_N];
    double levels[TLC_LEVELS];
    long errors = 0;

    if (ptype < 0 || ptype >= TLC_PTYPES)
        return -1.0;
    read_levels(offsets, levels);
    for (int cw = 0; cw < TKN_MODEL_PAGE_CWS; cw++)
        errors += read_codeword(die, row, ptype, levels, cw, bits);
    return (double)errors / (double)TLC_CELLS;
}

/* Sum the Gaussian tails in which a state reads wrong */
static double state_error(int state, int ptype, const double *levels)
{
    double sigma = sqrt(tlc.sigma[state] * tlc.sigma[state] + READ_NOISE_MV * READ_NOISE_MV);
    double bounds[TLC_LEVELS];
    int count = 0;
    int ideal = ideal_bit(state, ptype);
    double error = 0.0;

    for (int l = 0; l < TLC_LEVELS; l++)
        if ((tlc_page_levels[ptype] >> l) & 1)
            bounds[count++] = levels[l];

    /* Sum the regions whose read bit differs from the ideal bit */
    for (int region = 0; region <= count; region++) {
        double low = region == 0 ? -INFINITY : bounds[region - 1];
        double high = region == count ? INFINITY : bounds[region];
        double below_high = 0.5 * erfc(-(high - tlc.mean[state]) / (sigma * SQRT2));
        double below_low = 0.5 * erfc(-(low - tlc.mean[state]) / (sigma * SQRT2));
        if ((1 ^ (region & 1)) != ideal && high > low)
            error += below_high - below_low;
    }
    return error;
}

double tkn_model_tlc_expected_rber(int ptype, const char *offsets)
{
    double levels[TLC_LEVELS];
    double error = 0.0;

    if (ptype < 0 || ptype >= TLC_PTYPES)
        return -1.0;
    tlc_ready();
    read_levels(offsets, levels);
    if (ptype == TLC_PTYPE_SLC)
        return 0.5 * (state_error(0, ptype, levels) + state_error(TLC_SLC_STATE, ptype, levels));
    for (int s = 0; s < TLC_STATES; s++)
        error += state_error(s, ptype, levels);
    return error / TLC_STATES;
}

/* Average the expected RBER of the three TLC pages at the default levels */
static double default_rber(void)
{
    static const char zero[TLC_LEVELS] = {0};

    return (tkn_model_tlc_expected_rber(0, zero) + tkn_model_tlc_expected_rber(1, zero) +
            tkn_model_tlc_expected_rber(2, zero)) / 3.0;
}

/* Choose the retention that gives the target RBER, dose kept */
int tkn_model_tlc_set_rber(double target)
{
    double saved = tlc.retention;
    double low = 0.0;
    double high = TLC_MAX_RETENTION;

    tlc_ready();
    saved = tlc.retention;
    tlc.retention = low;
    tlc_update_states();
    if (default_rber() > target)
        goto unreachable;
    tlc.retention = high;
    tlc_update_states();
    if (default_rber() < target)
        goto unreachable;

    for (int step = 0; step < 60; step++) {
        tlc.retention = 0.5 * (low + high);
        tlc_update_states();
        if (default_rber() < target)
            low = tlc.retention;
        else
            high = tlc.retention;
    }
    tlc.retention = 0.5 * (low + high);
    tlc_update_states();
    return 0;

unreachable:
    tlc.retention = saved;
    tlc_update_states();
    return -1;
}

double tkn_model_tlc_retention(void)
{
    tlc_ready();
    return tlc.retention;
}

int tkn_model_tlc_gray(int state)
{
    return state >= 0 && state < TLC_STATES ? tlc_gray[state] : -1;
}

int tkn_model_tlc_ideal_bit(int state, int ptype)
{
    if (state < 0 || state >= TLC_STATES || ptype < 0 || ptype >= TLC_PTYPES)
        return -1;
    return ideal_bit(state, ptype);
}

/* Program every TLC page of a row with random encoded sectors */
void tkn_model_tlc_fill_row(int die, int row, unsigned int seed)
{
    static unsigned short page[TKN_MODEL_PAGE_WORDS];
    static unsigned char sector[TKN_MODEL_SECTOR];

    for (int ptype = 0; ptype < TLC_PTYPE_SLC; ptype++) {
        for (int cw = 0; cw < TKN_MODEL_PAGE_CWS; cw++) {
            tkn_model_make_sector(seed * 31u + (unsigned int)(ptype * TKN_MODEL_PAGE_CWS + cw), sector);
            tkn_model_encode(sector, row, cw, page + cw * TKN_MODEL_WORDS);
        }
        tkn_model_tlc_program(die, row, ptype, page);
    }
}
