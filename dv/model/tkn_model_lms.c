/* Takin-ECC model layered min-sum decoder */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "tkn_model_int.h"
#include "tkn_code.h"

#define LMS_Q_MAX   31
#define LMS_MSG_MAX 15
#define LMS_SCALE_ROUND 1
#define LMS_ALL_FLAGS ((1u << TKN_MODEL_ROWS) - 1u)

extern tkn_code_t tkn_model_code_lib;

tkn_model_layers_t tkn_model_layers;
static int lms_layers_loaded;

static int8_t lms_app[TKN_MODEL_N];
static int8_t lms_msg[TKN_MODEL_EDGES][TKN_MODEL_Z];
static int lms_last_check;

static int clip(int value, int limit)
{
    return value > limit ? limit : value < -limit ? -limit : value;
}

/*
 * Take the layer order and the edge order of every layer from the code
 * include, and confirm each edge against the base matrix derived from the
 * syndrome, so that both views of the code agree.
 */
int tkn_model_layers_derive(void)
{
    const tkn_code_t *lib = &tkn_model_code_lib;
    const tkn_model_code_t *code = &tkn_model_code;
    tkn_model_layers_t *layers = &tkn_model_layers;
    int seen_row[TKN_MODEL_ROWS] = {0};
    int edges = 0;

    memset(layers, 0, sizeof *layers);
    for (int p = 0; p < TKN_MODEL_ROWS; p++) {
        int row = lib->layer_order[p];
        int start = lib->layer_start[p];
        int degree = lib->layer_deg[p];
        int used[TKN_MODEL_COLS] = {0};

        if (row < 0 || row >= TKN_MODEL_ROWS || seen_row[row] || start != edges ||
            degree <= 0 || degree > TKN_MODEL_MAX_LAYER_DEG) {
            fprintf(stderr, "tkn_model: layer %d of the include is malformed\n", p);
            return -1;
        }
        seen_row[row] = 1;
        layers->row[p] = row;
        layers->start[p] = start;
        layers->degree[p] = degree;

        for (int e = 0; e < degree; e++) {
            int col = lib->layer_edge_col[start + e];
            int shift = lib->layer_edge_shift[start + e];
            int found = 0;
            if (col < 0 || col >= TKN_MODEL_COLS || used[col]) {
                fprintf(stderr, "tkn_model: layer %d edge %d names column %d twice or out of range\n",
                        p, e, col);
                return -1;
            }
            for (int k = 0; k < code->weight[col]; k++)
                found |= code->row[col][k] == row && code->shift[col][k] == shift;
            if (!found) {
                fprintf(stderr, "tkn_model: layer %d edge %d (column %d shift %d) is not a circulant of row %d\n",
                        p, e, col, shift, row);
                return -1;
            }
            used[col] = 1;
            layers->col[start + e] = col;
            layers->shift[start + e] = shift;
            layers->col_layers[col] |= 1u << p;
        }
        edges += degree;
    }
    if (edges != code->circulants || edges != TKN_MODEL_EDGES) {
        fprintf(stderr, "tkn_model: the layers hold %d edges, the code %d\n", edges, code->circulants);
        return -1;
    }
    lms_layers_loaded = tkn_model_loaded;
    return 0;
}

/* Derive the layers on first use; a decoder without them cannot run */
void tkn_model_lms_ready(void)
{
    if (lms_layers_loaded)
        return;
    if (!tkn_model_loaded || tkn_model_layers_derive() != 0) {
        fprintf(stderr, "tkn_model: layered decoding needs a loaded code with valid layer tables\n");
        exit(2);
    }
}

/* Run one layer; returns the layers whose flags a changed decision clears */
static uint32_t lms_layer(int p, int8_t *app, int *satisfied)
{
    const tkn_model_layers_t *layers = &tkn_model_layers;
    int start = layers->start[p];
    int degree = layers->degree[p];
    uint32_t cleared = 0;
    int parity_ok = 1;

    for (int r = 0; r < TKN_MODEL_Z; r++) {
        int q[TKN_MODEL_MAX_LAYER_DEG];
        int bit[TKN_MODEL_MAX_LAYER_DEG];
        int m1 = LMS_Q_MAX + 1;
        int m2 = LMS_Q_MAX + 1;
        int idx = 0;
        int sgn = 0;
        int parity = 0;

        /* Subtract the old messages and find the two smallest magnitudes */
        for (int e = 0; e < degree; e++) {
            int g = start + e;
            int v = TKN_MODEL_Z * layers->col[g] + ((r + layers->shift[g]) & (TKN_MODEL_Z - 1));
            int magnitude;
            bit[e] = v;
            parity ^= app[v] < 0;
            q[e] = clip(app[v] - lms_msg[g][r], LMS_Q_MAX);
            magnitude = q[e] < 0 ? -q[e] : q[e];
            sgn ^= q[e] < 0;
            if (magnitude < m1) {
                m2 = m1;
                m1 = magnitude;
                idx = e;
            } else if (magnitude < m2) {
                m2 = magnitude;
            }
        }
        parity_ok &= parity == 0;

        /* Scale by 0.75 and write the new messages and APP values */
        {
            int s1 = (3 * m1 + LMS_SCALE_ROUND) >> 2;
            int s2 = (3 * m2 + LMS_SCALE_ROUND) >> 2;
            s1 = s1 > LMS_MSG_MAX ? LMS_MSG_MAX : s1;
            s2 = s2 > LMS_MSG_MAX ? LMS_MSG_MAX : s2;
            for (int e = 0; e < degree; e++) {
                int g = start + e;
                int magnitude = e == idx ? s2 : s1;
                int message = (sgn ^ (q[e] < 0)) ? -magnitude : magnitude;
                int value = clip(q[e] + message, TKN_MODEL_APP_MAX);
                int v = bit[e];
                lms_msg[g][r] = (int8_t)message;
                if ((value < 0) != (app[v] < 0))
                    cleared |= layers->col_layers[layers->col[g]];
                app[v] = (int8_t)value;
            }
        }
    }
    *satisfied = parity_ok;
    return cleared;
}

int tkn_model_lms_run(const int8_t *llr, uint8_t *decision, tkn_model_lms_t *result)
{
    static uint8_t syn[TKN_MODEL_M];
    uint32_t flags = 0;
    int done = 0;

    tkn_model_lms_ready();
    memset(result, 0, sizeof *result);
    memset(lms_msg, 0, sizeof lms_msg);
    for (int n = 0; n < TKN_MODEL_N; n++)
        lms_app[n] = (int8_t)clip(llr[n], TKN_MODEL_APP_MAX);

    for (int iteration = 1; iteration <= TKN_MODEL_LMS_ITERATIONS && !done; iteration++) {
        result->iterations = iteration;
        for (int p = 0; p < TKN_MODEL_ROWS; p++) {
            int satisfied;
            uint32_t cleared = lms_layer(p, lms_app, &satisfied);

            /* Set the flag on the values read, then clear on changed decisions */
            if (satisfied)
                flags |= 1u << p;
            else
                flags &= ~(1u << p);
            flags &= ~cleared;
            result->layers++;
            result->flag_trace[result->layers - 1] = (uint16_t)flags;
            if (flags == LMS_ALL_FLAGS) {
                done = 1;
                break;
            }
        }
    }

    for (int n = 0; n < TKN_MODEL_N; n++)
        decision[n] = lms_app[n] < 0;
    tkn_model_syndrome(decision, syn);
    result->weight = tkn_model_weight(syn);

    /* Decide by the final check after the last iteration */
    if (done) {
        result->success = 1;
    } else {
        result->success = result->weight == 0;
        result->final_check = 1;
    }
    lms_last_check = result->final_check;
    return result->success;
}

const int8_t *tkn_model_lms_app_values(void)
{
    return lms_app;
}

int tkn_model_lms_decode(const char *llr, svBitVecVal *dec, int *info)
{
    static int8_t values[TKN_MODEL_N];
    static uint8_t decision[TKN_MODEL_N];
    tkn_model_lms_t result;

    for (int n = 0; n < TKN_MODEL_N; n++)
        values[n] = (int8_t)(signed char)llr[n];
    tkn_model_lms_run(values, decision, &result);
    tkn_model_bits_to_blocks(decision, dec);
    for (int i = 0; i < 8; i++)
        info[i] = 0;
    info[0] = result.success;
    info[1] = result.iterations;
    info[2] = result.layers;
    info[3] = result.weight;
    info[4] = result.final_check;
    return result.success;
}

int tkn_model_lms_check_pass(void)
{
    return lms_last_check;
}

void tkn_model_lms_app(char *app)
{
    for (int n = 0; n < TKN_MODEL_N; n++)
        app[n] = (char)lms_app[n];
}
