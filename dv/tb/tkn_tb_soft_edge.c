/* Soft codewords with check minima at the row ends */

#include <math.h>
#include <string.h>
#include "tkn_model_int.h"

#define EDGE_PAIRS  3
#define EDGE_CHECKS (TKN_MODEL_ROWS * TKN_MODEL_Z)
#define EDGE_Q_MAX  31
#define EDGE_MSG_MAX 15

/* Kinds of codeword */
#define KIND_FIRST 0
#define KIND_LAST  1
#define KIND_TIE   2
#define KIND_MIXED 3
#define KIND_CLEAN 4

/*
 * Slips of one edge at the row ends: the minimum's position at edge 0 seen
 * at edge 1, edge 0 left out of the minimum, the last edge left out of it,
 * edge 0's sign left out of the product, and the minimum's position at the
 * last edge seen at the edge before it
 */
#define SLIP_NONE        0
#define SLIP_IDX_FIRST   1
#define SLIP_SKIP_FIRST  2
#define SLIP_SKIP_LAST   3
#define SLIP_SIGN_FIRST  4
#define SLIP_IDX_LAST    5
#define SLIPS            6

/* Fields of the info array */
#define INFO_SUCCESS   0
#define INFO_ITERS     1
#define INFO_WEIGHT    2
#define INFO_CHECK     3
#define INFO_ERRORS    4
#define INFO_PLANTED   5
#define INFO_AT_FIRST  6
#define INFO_AT_LAST   7
#define INFO_TIES      8
#define INFO_SIGMA_PM  9
#define INFO_ATTEMPTS  10
#define INFO_REPLICA   11
#define INFO_CORRECTED 12
#define INFO_SLIPS     13
#define INFO_WORDS     16

static uint8_t edge_codeword[TKN_MODEL_N];
static uint8_t edge_bins[TKN_MODEL_N];
static int8_t edge_llr[TKN_MODEL_N];
static uint8_t edge_decision[TKN_MODEL_N];
static int8_t edge_app[TKN_MODEL_N];
static int8_t edge_msg[TKN_MODEL_EDGES][TKN_MODEL_Z];
static uint8_t edge_check_used[EDGE_CHECKS];

static int clip(int value, int limit)
{
    return value > limit ? limit : value < -limit ? -limit : value;
}

static int scaled(int magnitude)
{
    int s = (3 * magnitude + 1) >> 2;
    return s > EDGE_MSG_MAX ? EDGE_MSG_MAX : s;
}

/* Bit of edge e of layer p in lane r */
static int edge_bit(int p, int e, int r)
{
    const tkn_model_layers_t *layers = &tkn_model_layers;
    int g = layers->start[p] + e;
    return TKN_MODEL_Z * layers->col[g] + ((r + layers->shift[g]) & (TKN_MODEL_Z - 1));
}

/* Position of a column's first layer in the layer order */
static int first_layer_of(int col)
{
    uint32_t set = tkn_model_layers.col_layers[col];
    for (int p = 0; p < TKN_MODEL_ROWS; p++)
        if (set & (1u << p))
            return p;
    return -1;
}

/* Lane of layer p whose check holds bit v, or -1 */
static int lane_of(int p, int v)
{
    const tkn_model_layers_t *layers = &tkn_model_layers;
    int col = v / TKN_MODEL_Z;
    int k = v % TKN_MODEL_Z;
    for (int e = 0; e < layers->degree[p]; e++) {
        int g = layers->start[p] + e;
        if (layers->col[g] == col)
            return (k - layers->shift[g]) & (TKN_MODEL_Z - 1);
    }
    return -1;
}

static void make_codeword(unsigned int seed)
{
    static unsigned char sector[TKN_MODEL_SECTOR];
    static uint8_t info[TKN_MODEL_K];

    tkn_model_make_sector(seed, sector);
    tkn_model_sector_to_info(sector, info);
    tkn_model_encode_bits(info, edge_codeword);
}

/* Quantize BPSK in Gaussian noise as the soft reads do, relative to the codeword */
static void background(uint64_t key, double sigma)
{
    static const double steps[EDGE_PAIRS] = {0.08, 0.16, 0.32};

    for (int n = 0; n < TKN_MODEL_N; n++) {
        double y = 1.0 + sigma * tkn_model_gauss_hash(key + (uint64_t)n);
        double magnitude = fabs(y);
        int level = EDGE_PAIRS;
        for (int k = EDGE_PAIRS - 1; k >= 0; k--)
            if (magnitude < steps[k])
                level = k;
        edge_bins[n] = (uint8_t)(4 * (y < 0.0) + level);
    }
}

/* Keep bit v at level 0 and lift every other level-0 bit of its check to level 1 */
static void plant_check(int p, int r, const int *weak, int count, uint64_t *state)
{
    int degree = tkn_model_layers.degree[p];

    for (int e = 0; e < degree; e++) {
        int v = edge_bit(p, e, r);
        int planted = 0;
        for (int i = 0; i < count; i++)
            planted |= weak[i] == e;
        if (planted)
            edge_bins[v] = (uint8_t)(4 * (tkn_model_next(state) & 1u));
        else if ((edge_bins[v] & 3u) == 0)
            edge_bins[v] = (uint8_t)((edge_bins[v] & 4u) | 1u);
    }
    edge_check_used[TKN_MODEL_Z * p + r] = 1;
}

/*
 * Plant checks whose smallest magnitude sits at edge 0, at the last edge, or
 * at both as a tie. A planted bit is a check's bit in the layer that reads it
 * first, so its first read in iteration 1 sees the channel value. A check of
 * a planted bit is not planted again, to keep one weak pair per check.
 */
static int plant(int kind, int limit, uint64_t *state)
{
    const tkn_model_layers_t *layers = &tkn_model_layers;
    int planted = 0;

    memset(edge_check_used, 0, sizeof edge_check_used);
    for (int t = 0; t < 4 * EDGE_CHECKS && planted < limit; t++) {
        int p = (int)(tkn_model_next(state) % TKN_MODEL_ROWS);
        int r = (int)(tkn_model_next(state) % TKN_MODEL_Z);
        int degree = layers->degree[p];
        int mode = kind == KIND_MIXED ? (int)(tkn_model_next(state) % 3) : kind;
        int weak[2];
        int count = 0;
        int clash = 0;

        if (mode == KIND_FIRST || mode == KIND_TIE)
            weak[count++] = 0;
        if (mode == KIND_LAST || mode == KIND_TIE)
            weak[count++] = degree - 1;
        for (int i = 0; i < count && !clash; i++) {
            int v = edge_bit(p, weak[i], r);
            uint32_t set = layers->col_layers[v / TKN_MODEL_Z];
            clash |= first_layer_of(v / TKN_MODEL_Z) != p;
            for (int q = 0; q < TKN_MODEL_ROWS && !clash; q++)
                if (set & (1u << q)) {
                    int lane = lane_of(q, v);
                    clash |= lane < 0 || edge_check_used[TKN_MODEL_Z * q + lane];
                }
        }
        if (clash)
            continue;
        plant_check(p, r, weak, count, state);
        for (int i = 0; i < count; i++) {
            int v = edge_bit(p, weak[i], r);
            uint32_t set = layers->col_layers[v / TKN_MODEL_Z];
            for (int q = 0; q < TKN_MODEL_ROWS; q++)
                if (set & (1u << q))
                    edge_check_used[TKN_MODEL_Z * q + lane_of(q, v)] = 1;
        }
        planted++;
    }
    return planted;
}

/* Merge the reads that the bins imply and convert them through the table */
static void bins_to_llr(uint32_t table_word)
{
    static uint8_t bits[TKN_MODEL_N];

    tkn_model_sfb_start();
    for (int n = 0; n < TKN_MODEL_N; n++)
        bits[n] = edge_codeword[n] ^ (edge_bins[n] >> 2);
    tkn_model_sfb_read_bits(0, bits, 1);
    for (int pair = 1; pair <= EDGE_PAIRS; pair++) {
        for (int n = 0; n < TKN_MODEL_N; n++)
            bits[n] = edge_codeword[n] ^ (edge_bins[n] >> 2) ^ ((edge_bins[n] & 3) < pair);
        tkn_model_sfb_read_bits(pair, bits, 1);
    }
    tkn_model_sfb_llr_values(table_word, edge_llr);
}

/*
 * Count, over every check read in the decode, where the smallest magnitude
 * sat: alone at edge 0 or at the last edge with a second smallest that
 * scales to another message, or tied between edge 0 and the last edge with
 * every other magnitude larger. The layer arithmetic follows the layered
 * min-sum of the specification. Without a slip the replica must end on the
 * model's APP values. With one, it reports whether the decode's outcome
 * seen at the ports (hard decisions or iteration count) differs from the
 * model's.
 */
static int replica(int slip, int iterations, int *at_first, int *at_last, int *ties)
{
    const tkn_model_layers_t *layers = &tkn_model_layers;
    const int8_t *model_app = tkn_model_lms_app_values();
    uint32_t all = (1u << TKN_MODEL_ROWS) - 1u;
    uint32_t flags = 0;
    int done = 0;
    int ran = 0;

    *at_first = *at_last = *ties = 0;
    memset(edge_msg, 0, sizeof edge_msg);
    for (int n = 0; n < TKN_MODEL_N; n++)
        edge_app[n] = (int8_t)clip(edge_llr[n], TKN_MODEL_APP_MAX);
    for (int iteration = 1; iteration <= TKN_MODEL_LMS_ITERATIONS && !done; iteration++) {
        if (slip == SLIP_NONE && iteration > iterations)
            break;
        ran = iteration;
        for (int p = 0; p < TKN_MODEL_ROWS && !done; p++) {
            int start = layers->start[p];
            int degree = layers->degree[p];
            uint32_t cleared = 0;
            int parity_ok = 1;
            for (int r = 0; r < TKN_MODEL_Z; r++) {
                int q[TKN_MODEL_MAX_LAYER_DEG];
                int bit[TKN_MODEL_MAX_LAYER_DEG];
                int m1 = EDGE_Q_MAX + 1, m2 = EDGE_Q_MAX + 1, m3 = EDGE_Q_MAX + 1;
                int idx = 0, idx2 = 0, sgn = 0, parity = 0;
                for (int e = 0; e < degree; e++) {
                    int g = start + e;
                    int v = edge_bit(p, e, r);
                    int magnitude;
                    bit[e] = v;
                    parity ^= edge_app[v] < 0;
                    q[e] = clip(edge_app[v] - edge_msg[g][r], EDGE_Q_MAX);
                    magnitude = q[e] < 0 ? -q[e] : q[e];
                    if (!(slip == SLIP_SIGN_FIRST && e == 0))
                        sgn ^= q[e] < 0;
                    if ((slip == SLIP_SKIP_FIRST && e == 0) || (slip == SLIP_SKIP_LAST && e == degree - 1))
                        continue;
                    if (magnitude < m1) {
                        m3 = m2;
                        m2 = m1;
                        idx2 = idx;
                        m1 = magnitude;
                        idx = e;
                    } else if (magnitude < m2) {
                        m3 = m2;
                        m2 = magnitude;
                        idx2 = e;
                    } else if (magnitude < m3) {
                        m3 = magnitude;
                    }
                }
                parity_ok &= parity == 0;
                if (m1 < m2 && scaled(m1) != scaled(m2)) {
                    *at_first += idx == 0;
                    *at_last += idx == degree - 1;
                }
                if (m1 == m2 && m2 < m3 && idx == 0 && idx2 == degree - 1)
                    (*ties)++;
                if (slip == SLIP_IDX_FIRST && idx == 0)
                    idx = 1;
                if (slip == SLIP_IDX_LAST && idx == degree - 1)
                    idx = degree - 2;
                for (int e = 0; e < degree; e++) {
                    int g = start + e;
                    int magnitude = e == idx ? scaled(m2) : scaled(m1);
                    int message = (sgn ^ (q[e] < 0)) ? -magnitude : magnitude;
                    int value = clip(q[e] + message, TKN_MODEL_APP_MAX);
                    int v = bit[e];
                    edge_msg[g][r] = (int8_t)message;
                    if ((value < 0) != (edge_app[v] < 0))
                        cleared |= layers->col_layers[layers->col[g]];
                    edge_app[v] = (int8_t)value;
                }
            }
            if (parity_ok)
                flags |= 1u << p;
            else
                flags &= ~(1u << p);
            flags &= ~cleared;
            done = flags == all;
        }
    }
    if (slip != SLIP_NONE) {
        if (ran != iterations)
            return 1;
        for (int n = 0; n < TKN_MODEL_N; n++)
            if ((edge_app[n] < 0) != (model_app[n] < 0))
                return 1;
        return 0;
    }
    for (int n = 0; n < TKN_MODEL_N; n++)
        if (edge_app[n] != model_app[n])
            return 0;
    return 1;
}

/* Slips that a codeword of each kind must expose */
static int slips_wanted(int kind)
{
    int sign = 1 << SLIP_SIGN_FIRST;

    switch (kind) {
    case KIND_FIRST:
        return sign | 1 << SLIP_IDX_FIRST | 1 << SLIP_SKIP_FIRST;
    case KIND_LAST:
        return sign | 1 << SLIP_IDX_LAST | 1 << SLIP_SKIP_LAST;
    case KIND_TIE:
        return sign | 1 << SLIP_SKIP_FIRST | 1 << SLIP_SKIP_LAST;
    case KIND_MIXED:
        return sign | 1 << SLIP_IDX_FIRST | 1 << SLIP_SKIP_FIRST | 1 << SLIP_SKIP_LAST | 1 << SLIP_IDX_LAST;
    default:
        return 0;
    }
}

/*
 * Search noise levels from a seed until the model decodes the codeword in
 * min_iters to max_iters iterations (success wanted), with an outcome that
 * each slip of the kind would change when screen is set, and return its bins
 * in the case-file form: the error in bit 2 and the level in bits 1 and 0.
 */
int tkn_tb_edge_case(int kind, unsigned int seed, unsigned int table_word, int min_iters,
                     int max_iters, int planted_limit, int screen, unsigned char *bins, int *info)
{
    uint64_t state = tkn_model_mix(0xED6E000000000000ull ^ seed);
    tkn_model_lms_t result;

    for (int i = 0; i < INFO_WORDS; i++)
        info[i] = 0;
    tkn_model_lms_ready();
    make_codeword(seed);
    for (int attempt = 0; attempt < 200; attempt++) {
        double sigma = kind == KIND_CLEAN ? 0.5 : 0.40 + 0.001 * (double)(tkn_model_next(&state) % 90);
        int planted;
        int errors = 0;
        int counts[3];
        int slips = 0;

        background(tkn_model_next(&state), sigma);
        planted = plant(kind == KIND_CLEAN ? KIND_MIXED : kind, planted_limit, &state);
        if (kind == KIND_CLEAN)
            for (int n = 0; n < TKN_MODEL_N; n++)
                edge_bins[n] &= 3u;
        for (int n = 0; n < TKN_MODEL_N; n++)
            errors += edge_bins[n] >> 2;
        bins_to_llr(table_word);
        tkn_model_lms_run(edge_llr, edge_decision, &result);
        if (!result.success || result.iterations < min_iters || result.iterations > max_iters)
            continue;
        for (int slip = 1; slip < SLIPS; slip++)
            if ((slips_wanted(kind) >> slip) & 1)
                slips |= replica(slip, result.iterations, &counts[0], &counts[1], &counts[2]) << slip;
        if (screen && slips != slips_wanted(kind))
            continue;

        info[INFO_SUCCESS] = result.success;
        info[INFO_ITERS] = result.iterations;
        info[INFO_WEIGHT] = result.weight;
        info[INFO_CHECK] = result.final_check;
        info[INFO_ERRORS] = errors;
        info[INFO_PLANTED] = planted;
        info[INFO_SIGMA_PM] = (int)(1000.0 * sigma + 0.5);
        info[INFO_ATTEMPTS] = attempt + 1;
        for (int n = 0; n < TKN_MODEL_N; n++)
            info[INFO_CORRECTED] += edge_decision[n] != tkn_model_sfb_centre()[n];
        info[INFO_SLIPS] = slips;
        info[INFO_REPLICA] = replica(SLIP_NONE, result.iterations, &info[INFO_AT_FIRST], &info[INFO_AT_LAST],
                                     &info[INFO_TIES]);
        memcpy(bins, edge_bins, TKN_MODEL_N);
        tkn_model_sfb_start();
        return 1;
    }
    tkn_model_sfb_start();
    return 0;
}
