/* Takin-ECC model floating-point layered decoders */

#include <math.h>
#include <string.h>
#include "tkn_model_int.h"

#define FLOAT_SCALE     0.75
#define PHI_MIN_ARG     1e-9
#define PHI_MAX_ARG     40.0

static double float_app[TKN_MODEL_N];
static double float_msg[TKN_MODEL_EDGES][TKN_MODEL_Z];

/* Gallager's phi(x) = -ln(tanh(x / 2)), its own inverse */
static double phi(double x)
{
    if (x < PHI_MIN_ARG)
        x = PHI_MIN_ARG;
    if (x > PHI_MAX_ARG)
        x = PHI_MAX_ARG;
    return -log(tanh(0.5 * x));
}

static void float_check(int algorithm, int start, int degree, int r)
{
    const tkn_model_layers_t *layers = &tkn_model_layers;
    double q[TKN_MODEL_MAX_LAYER_DEG];
    double term[TKN_MODEL_MAX_LAYER_DEG];
    int bit[TKN_MODEL_MAX_LAYER_DEG];
    double m1 = INFINITY;
    double m2 = INFINITY;
    double sum = 0.0;
    int idx = 0;
    int sgn = 0;

    /* Subtract the old messages */
    for (int e = 0; e < degree; e++) {
        int g = start + e;
        double magnitude;
        bit[e] = TKN_MODEL_Z * layers->col[g] + ((r + layers->shift[g]) & (TKN_MODEL_Z - 1));
        q[e] = float_app[bit[e]] - float_msg[g][r];
        magnitude = fabs(q[e]);
        sgn ^= q[e] < 0.0;
        if (algorithm == TKN_MODEL_FLOAT_SP) {
            term[e] = phi(magnitude);
            sum += term[e];
        } else if (magnitude < m1) {
            m2 = m1;
            m1 = magnitude;
            idx = e;
        } else if (magnitude < m2) {
            m2 = magnitude;
        }
    }

    /* Form the new messages and APP values */
    for (int e = 0; e < degree; e++) {
        int g = start + e;
        double magnitude;
        double message;
        if (algorithm == TKN_MODEL_FLOAT_SP)
            magnitude = phi(sum - term[e]);
        else
            magnitude = FLOAT_SCALE * (e == idx ? m2 : m1);
        message = (sgn ^ (q[e] < 0.0)) ? -magnitude : magnitude;
        float_msg[g][r] = message;
        float_app[bit[e]] = q[e] + message;
    }
}

/*
 * Layered decoding in the layer and edge order of the bit-exact decoder,
 * with the syndrome checked after every iteration, at most 20 iterations.
 */
int tkn_model_float_decode(int algorithm, const double *llr, uint8_t *decision,
                           tkn_model_float_t *result)
{
    static uint8_t syn[TKN_MODEL_M];
    const tkn_model_layers_t *layers = &tkn_model_layers;

    tkn_model_lms_ready();
    memset(result, 0, sizeof *result);
    memset(float_msg, 0, sizeof float_msg);
    memcpy(float_app, llr, sizeof float_app);

    for (int n = 0; n < TKN_MODEL_N; n++)
        decision[n] = float_app[n] < 0.0;
    tkn_model_syndrome(decision, syn);
    if (tkn_model_weight(syn) == 0) {
        result->success = 1;
        return 1;
    }

    for (int iteration = 1; iteration <= TKN_MODEL_LMS_ITERATIONS; iteration++) {
        result->iterations = iteration;
        for (int p = 0; p < TKN_MODEL_ROWS; p++)
            for (int r = 0; r < TKN_MODEL_Z; r++)
                float_check(algorithm, layers->start[p], layers->degree[p], r);
        for (int n = 0; n < TKN_MODEL_N; n++)
            decision[n] = float_app[n] < 0.0;
        tkn_model_syndrome(decision, syn);
        if (tkn_model_weight(syn) == 0) {
            result->success = 1;
            break;
        }
    }
    return result->success;
}
