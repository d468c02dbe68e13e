/* QC-LDPC code library */

#ifndef TKN_CODE_H
#define TKN_CODE_H

#include <stdint.h>

#define TKN_CODE_ROWS 15
#define TKN_CODE_COLS 145
#define TKN_CODE_INFO_COLS 130
#define TKN_CODE_Z 128
#define TKN_CODE_N (TKN_CODE_COLS * TKN_CODE_Z)
#define TKN_CODE_K (TKN_CODE_INFO_COLS * TKN_CODE_Z)
#define TKN_CODE_M (TKN_CODE_ROWS * TKN_CODE_Z)
#define TKN_CODE_EDGES 551
#define TKN_CODE_MAX_COL_DEG 4
#define TKN_CODE_ROW_DEG_LIMIT 37
#define TKN_CODE_NO_ROW 15

/* Every table of the generated include file. Columns, rows and layers are
 * numbered as in the include, and shift[][] is -1 where the base matrix has
 * no circulant. */
typedef struct {
    int max_row_deg;
    int parity_shift;

    int col_weight[TKN_CODE_COLS];
    int col_row[TKN_CODE_COLS][TKN_CODE_MAX_COL_DEG];
    int col_shift[TKN_CODE_COLS][TKN_CODE_MAX_COL_DEG];
    int col_delta[TKN_CODE_COLS][TKN_CODE_MAX_COL_DEG];
    uint32_t col_row_mask[TKN_CODE_COLS];
    uint32_t col_layer_mask[TKN_CODE_COLS];

    int row_deg[TKN_CODE_ROWS];
    int row_start[TKN_CODE_ROWS];
    int row_edge_col[TKN_CODE_EDGES];
    int row_edge_shift[TKN_CODE_EDGES];
    int row_last_col[TKN_CODE_ROWS];
    int row_last_shift[TKN_CODE_ROWS];
    int row_layer[TKN_CODE_ROWS];

    int layer_order[TKN_CODE_ROWS];
    int layer_deg[TKN_CODE_ROWS];
    int layer_start[TKN_CODE_ROWS];
    int layer_edge_col[TKN_CODE_EDGES];
    int layer_edge_shift[TKN_CODE_EDGES];

    int shift[TKN_CODE_ROWS][TKN_CODE_COLS];
} tkn_code_t;

/* Parse the include file. Returns 0, or -1 after printing the file, line and
 * reason to stderr. */
int tkn_code_load(const char *path, tkn_code_t *code);

/* Check the code structure and every table against the column tables.
 * Returns 0, or -1 with the first broken rule in msg. */
int tkn_code_check(const tkn_code_t *code, char *msg, int len);

/* Girth of the expanded Tanner graph from the column tables. Returns 0
 * without cycles, -1 for a slot outside the graph or out of memory. */
int tkn_code_girth(const tkn_code_t *code);

/* Bits are one byte each, 0 or 1. Syndrome bit i*Z+r is check r of row i.
 * Both functions use the row edge lists of a code that passed the check. */
void tkn_code_syndrome(const tkn_code_t *code, const uint8_t *bits, uint8_t *syndrome);

/* Systematic encoding: info is TKN_CODE_K bits, codeword TKN_CODE_N bits */
void tkn_code_encode(const tkn_code_t *code, const uint8_t *info, uint8_t *codeword);

#endif
