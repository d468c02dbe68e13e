/* Takin-ECC model code structure and encoder */

#include <stdio.h>
#include <string.h>
#include "tkn_model_int.h"
#include "tkn_code.h"

tkn_model_code_t tkn_model_code;

extern tkn_code_t tkn_model_code_lib;

/* Find the circulants of a column from the syndrome of a unit vector */
static int column_checks(int bit, int *checks, int max_checks)
{
    static uint8_t bits[TKN_MODEL_N];
    static uint8_t syn[TKN_MODEL_M];
    int count = 0;

    memset(bits, 0, sizeof bits);
    bits[bit] = 1;
    tkn_code_syndrome(&tkn_model_code_lib, bits, syn);
    for (int c = 0; c < TKN_MODEL_M; c++) {
        if (!syn[c])
            continue;
        if (count >= max_checks)
            return -1;
        checks[count++] = c;
    }
    return count;
}

/*
 * Rebuild the base matrix from the code library's syndrome so that the
 * model depends only on the library's functions. Bit 128*j + k meets check
 * 128*i + ((k - s) mod 128), which is checked for two bits of every column.
 */
int tkn_model_code_derive(void)
{
    tkn_model_code_t *code = &tkn_model_code;
    int row_degree[TKN_MODEL_ROWS] = {0};

    memset(code, 0, sizeof *code);
    for (int j = 0; j < TKN_MODEL_COLS; j++) {
        int checks[TKN_MODEL_MAX_EDGES + 1];
        int count = column_checks(TKN_MODEL_Z * j, checks, TKN_MODEL_MAX_EDGES);
        if (count <= 0) {
            fprintf(stderr, "tkn_model: column %d has no valid check list\n", j);
            return -1;
        }
        code->weight[j] = count;
        for (int e = 0; e < count; e++) {
            int i = checks[e] / TKN_MODEL_Z;
            int r = checks[e] % TKN_MODEL_Z;
            code->row[j][e] = i;
            code->shift[j][e] = (TKN_MODEL_Z - r) % TKN_MODEL_Z;
            row_degree[i]++;
        }
        code->circulants += count;

        /* Confirm the circulant structure on the last bit of the block */
        int last[TKN_MODEL_MAX_EDGES + 1];
        int k = TKN_MODEL_Z - 1;
        if (column_checks(TKN_MODEL_Z * j + k, last, TKN_MODEL_MAX_EDGES) != count) {
            fprintf(stderr, "tkn_model: column %d is not circulant\n", j);
            return -1;
        }
        for (int e = 0; e < count; e++) {
            int expect = TKN_MODEL_Z * code->row[j][e] +
                         ((k - code->shift[j][e]) & (TKN_MODEL_Z - 1));
            int found = 0;
            for (int f = 0; f < count; f++)
                found |= last[f] == expect;
            if (!found) {
                fprintf(stderr, "tkn_model: column %d is not circulant\n", j);
                return -1;
            }
        }
    }

    for (int i = 0; i < TKN_MODEL_ROWS; i++)
        if (row_degree[i] > code->max_row_degree)
            code->max_row_degree = row_degree[i];

    /* Check the parity structure the encoder relies on */
    for (int j = 0; j < TKN_MODEL_INFO_COLS; j++) {
        if (code->weight[j] != 4) {
            fprintf(stderr, "tkn_model: information column %d has weight %d\n",
                    j, code->weight[j]);
            return -1;
        }
    }
    if (code->weight[130] != 3 || code->row[130][0] != 0 || code->row[130][1] != 7 ||
        code->row[130][2] != 14 || code->shift[130][1] != 0 ||
        code->shift[130][0] != code->shift[130][2]) {
        fprintf(stderr, "tkn_model: parity column 130 is not (a, 0, a) in rows 0, 7, 14\n");
        return -1;
    }
    code->parity_shift = code->shift[130][0];
    for (int t = 1; t < 15; t++) {
        int j = 130 + t;
        if (code->weight[j] != 2 || code->row[j][0] != t - 1 || code->row[j][1] != t ||
            code->shift[j][0] != 0 || code->shift[j][1] != 0) {
            fprintf(stderr, "tkn_model: parity column %d is not a staircase pair\n", j);
            return -1;
        }
    }
    return 0;
}

/* Compute the syndrome from the derived base matrix */
void tkn_model_syndrome(const uint8_t *bits, uint8_t *syn)
{
    const tkn_model_code_t *code = &tkn_model_code;

    memset(syn, 0, TKN_MODEL_M);
    for (int j = 0; j < TKN_MODEL_COLS; j++) {
        const uint8_t *block = bits + TKN_MODEL_Z * j;
        for (int e = 0; e < code->weight[j]; e++) {
            uint8_t *rows = syn + TKN_MODEL_Z * code->row[j][e];
            int s = code->shift[j][e];
            for (int r = 0; r < TKN_MODEL_Z; r++)
                rows[r] ^= block[(r + s) & (TKN_MODEL_Z - 1)];
        }
    }
}

int tkn_model_weight(const uint8_t *syn)
{
    int weight = 0;

    for (int c = 0; c < TKN_MODEL_M; c++)
        weight += syn[c];
    return weight;
}

/* Encode by the parity recursion of the specification */
void tkn_model_encode_bits(const uint8_t *info, uint8_t *cw)
{
    const tkn_model_code_t *code = &tkn_model_code;
    uint8_t lambda[TKN_MODEL_ROWS][TKN_MODEL_Z];
    uint8_t *parity = cw + TKN_MODEL_K;
    int a = code->parity_shift;

    memcpy(cw, info, TKN_MODEL_K);
    memset(lambda, 0, sizeof lambda);
    for (int j = 0; j < TKN_MODEL_INFO_COLS; j++) {
        const uint8_t *block = info + TKN_MODEL_Z * j;
        for (int e = 0; e < code->weight[j]; e++) {
            uint8_t *row = lambda[code->row[j][e]];
            int s = code->shift[j][e];
            for (int r = 0; r < TKN_MODEL_Z; r++)
                row[r] ^= block[(r + s) & (TKN_MODEL_Z - 1)];
        }
    }

    /* Solve p0, then walk the staircase */
    memset(parity, 0, TKN_MODEL_M);
    for (int i = 0; i < TKN_MODEL_ROWS; i++)
        for (int r = 0; r < TKN_MODEL_Z; r++)
            parity[r] ^= lambda[i][r];
    for (int r = 0; r < TKN_MODEL_Z; r++)
        parity[TKN_MODEL_Z + r] = lambda[0][r] ^ parity[(r + a) & (TKN_MODEL_Z - 1)];
    for (int t = 1; t <= 13; t++) {
        uint8_t *next = parity + TKN_MODEL_Z * (t + 1);
        const uint8_t *prev = parity + TKN_MODEL_Z * t;
        for (int r = 0; r < TKN_MODEL_Z; r++)
            next[r] = lambda[t][r] ^ prev[r] ^ (t == 7 ? parity[r] : 0);
    }
}

/* Count 4-cycles of the base matrix: two rows, two columns, equal shift differences */
int tkn_model_four_cycles(void)
{
    static int shift[TKN_MODEL_ROWS][TKN_MODEL_COLS];
    const tkn_model_code_t *code = &tkn_model_code;
    int cycles = 0;

    for (int i = 0; i < TKN_MODEL_ROWS; i++)
        for (int j = 0; j < TKN_MODEL_COLS; j++)
            shift[i][j] = -1;
    for (int j = 0; j < TKN_MODEL_COLS; j++)
        for (int e = 0; e < code->weight[j]; e++)
            shift[code->row[j][e]][j] = code->shift[j][e];

    for (int i1 = 0; i1 < TKN_MODEL_ROWS; i1++) {
        for (int i2 = i1 + 1; i2 < TKN_MODEL_ROWS; i2++) {
            for (int j1 = 0; j1 < TKN_MODEL_COLS; j1++) {
                if (shift[i1][j1] < 0 || shift[i2][j1] < 0)
                    continue;
                for (int j2 = j1 + 1; j2 < TKN_MODEL_COLS; j2++) {
                    if (shift[i1][j2] < 0 || shift[i2][j2] < 0)
                        continue;
                    int sum = shift[i1][j1] - shift[i2][j1] + shift[i2][j2] - shift[i1][j2];
                    if ((sum % TKN_MODEL_Z + TKN_MODEL_Z) % TKN_MODEL_Z == 0)
                        cycles++;
                }
            }
        }
    }
    return cycles;
}
