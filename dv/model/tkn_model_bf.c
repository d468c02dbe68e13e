/* Takin-ECC model bit-flipping decoder */

#include <string.h>
#include "tkn_model_int.h"

#define BF_MAX_ITERATIONS 8
#define BF_WMAX_MASK      0x7FFu
#define BF_THR_SHIFT      16
#define BF_THR_MASK       0x7u
#define BF_SWEEP_SHIFT    20
#define BF_THR_ENTRIES    8

/* Entry of the threshold table selected by a syndrome weight */
static uint32_t bf_entry(const uint32_t *thr_regs, int weight)
{
    for (int e = 0; e < BF_THR_ENTRIES; e++)
        if ((uint32_t)weight <= (thr_regs[e] & BF_WMAX_MASK))
            return thr_regs[e];
    return thr_regs[BF_THR_ENTRIES - 1];
}

int tkn_model_bf_threshold(const uint32_t *thr_regs, int weight)
{
    return (int)((bf_entry(thr_regs, weight) >> BF_THR_SHIFT) & BF_THR_MASK);
}

int tkn_model_bf_sweep(const uint32_t *thr_regs, int weight)
{
    return (int)((bf_entry(thr_regs, weight) >> BF_SWEEP_SHIFT) & 1u);
}

/*
 * Decode one descrambled word. Returns the outcome kind: clean when the
 * received syndrome is already zero (no iteration runs), otherwise
 * bit-flipping success or failure.
 */
int tkn_model_bf_decode(const uint8_t *received, uint8_t *decision,
                        const uint32_t *thr_regs, tkn_model_bf_t *result)
{
    static uint8_t syn[TKN_MODEL_M];
    const tkn_model_code_t *code = &tkn_model_code;
    int weight;
    int threshold;
    int next_threshold;
    int sweep;
    int next_sweep;

    memset(result, 0, sizeof *result);
    memcpy(decision, received, TKN_MODEL_N);
    tkn_model_syndrome(decision, syn);
    weight = tkn_model_weight(syn);
    result->weight_initial = weight;
    result->weight_final = weight;
    if (weight == 0) {
        result->kind = TKN_MODEL_CLEAN;
        return result->kind;
    }

    next_threshold = tkn_model_bf_threshold(thr_regs, weight);
    next_sweep = tkn_model_bf_sweep(thr_regs, weight);
    result->threshold_first = next_threshold;

    for (int iteration = 1; iteration <= BF_MAX_ITERATIONS; iteration++) {
        threshold = next_threshold;
        sweep = next_sweep;
        result->iterations = iteration;

        for (int j = 0; j < TKN_MODEL_COLS; j++) {
            int w = code->weight[j];
            int unsatisfied[TKN_MODEL_Z];
            uint8_t flip[TKN_MODEL_Z];
            uint8_t *d = decision + TKN_MODEL_Z * j;
            const uint8_t *r = received + TKN_MODEL_Z * j;
            int any = 0;

            /* Count unsatisfied checks on the current syndrome */
            memset(unsatisfied, 0, sizeof unsatisfied);
            for (int e = 0; e < w; e++) {
                const uint8_t *rows = syn + TKN_MODEL_Z * code->row[j][e];
                int s = code->shift[j][e];
                for (int k = 0; k < TKN_MODEL_Z; k++)
                    unsatisfied[k] += rows[(k - s) & (TKN_MODEL_Z - 1)];
            }

            /* Vote: information bits on the threshold, parity bits on all checks */
            for (int k = 0; k < TKN_MODEL_Z; k++) {
                int u = unsatisfied[k];
                int x = d[k] != r[k];
                if (w == 4) {
                    flip[k] = u >= 1 && u + x >= threshold;
                } else {
                    const uint8_t *lower = syn + TKN_MODEL_Z * code->row[j][0];
                    int lower_unsat = lower[(k - code->shift[j][0]) & (TKN_MODEL_Z - 1)];
                    flip[k] = u == w || (x && u >= 1) || (sweep && w == 2 && lower_unsat);
                }
                any |= flip[k];
            }

            /* Apply the block's flips before the next block */
            if (any) {
                for (int k = 0; k < TKN_MODEL_Z; k++) {
                    if (!flip[k])
                        continue;
                    d[k] ^= 1;
                    result->flips++;
                    for (int e = 0; e < w; e++) {
                        uint8_t *check = syn + TKN_MODEL_Z * code->row[j][e] +
                                         ((k - code->shift[j][e]) & (TKN_MODEL_Z - 1));
                        weight += *check ? -1 : 1;
                        *check ^= 1;
                    }
                }
            }

            if (j == TKN_MODEL_INFO_COLS - 1) {
                next_threshold = tkn_model_bf_threshold(thr_regs, weight);
                next_sweep = tkn_model_bf_sweep(thr_regs, weight);
            }

            if (weight == 0)
                break;
        }
        if (weight == 0)
            break;
    }

    result->weight_final = weight;
    result->kind = weight == 0 ? TKN_MODEL_BF_OK : TKN_MODEL_BF_FAIL;
    for (int n = 0; n < TKN_MODEL_N; n++)
        result->corrected += decision[n] != received[n];
    return result->kind;
}
