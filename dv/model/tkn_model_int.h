/* Takin-ECC reference model internals */

#ifndef TKN_MODEL_INT_H
#define TKN_MODEL_INT_H

#include <stdint.h>
#include "tkn_model.h"

/* Code structure as seen through the code library */
#define TKN_MODEL_INFO_COLS 130
#define TKN_MODEL_MAX_EDGES 4

typedef struct {
    int weight[TKN_MODEL_COLS];
    int row[TKN_MODEL_COLS][TKN_MODEL_MAX_EDGES];
    int shift[TKN_MODEL_COLS][TKN_MODEL_MAX_EDGES];
    int circulants;
    int max_row_degree;
    int parity_shift;
} tkn_model_code_t;

extern tkn_model_code_t tkn_model_code;
extern int tkn_model_loaded;

/* Layer order and edge order of the layered decoder */
#define TKN_MODEL_EDGES          551
#define TKN_MODEL_MAX_LAYER_DEG  40
#define TKN_MODEL_APP_MAX        63
#define TKN_MODEL_LMS_ITERATIONS 20

typedef struct {
    int row[TKN_MODEL_ROWS];
    int start[TKN_MODEL_ROWS];
    int degree[TKN_MODEL_ROWS];
    int col[TKN_MODEL_EDGES];
    int shift[TKN_MODEL_EDGES];
    uint32_t col_layers[TKN_MODEL_COLS];
} tkn_model_layers_t;

extern tkn_model_layers_t tkn_model_layers;
int tkn_model_layers_derive(void);

/* Register mirror, one word per 4-byte address up to 0x3FC */
#define TKN_MODEL_REG_WORDS 256
extern uint32_t tkn_model_reg[TKN_MODEL_REG_WORDS];
void tkn_model_reset_regs(void);

/* Code, syndrome and encoder */
int tkn_model_code_derive(void);
void tkn_model_syndrome(const uint8_t *bits, uint8_t *syn);
int tkn_model_weight(const uint8_t *syn);
void tkn_model_encode_bits(const uint8_t *info, uint8_t *cw);
int tkn_model_four_cycles(void);

/* Bit-flipping decoder */
typedef struct {
    int kind;
    int iterations;
    int corrected;
    int weight_initial;
    int weight_final;
    int threshold_first;
    int flips;
} tkn_model_bf_t;

int tkn_model_bf_sweep(const uint32_t *thr_regs, int weight);
int tkn_model_bf_threshold(const uint32_t *thr_regs, int weight);
int tkn_model_bf_decode(const uint8_t *received, uint8_t *decision,
                        const uint32_t *thr_regs, tkn_model_bf_t *result);

/* Bit-exact layered min-sum; flag_trace holds the flags after each layer */
typedef struct {
    int success;
    int iterations;
    int layers;
    int weight;
    int final_check;
    uint16_t flag_trace[TKN_MODEL_LMS_ITERATIONS * TKN_MODEL_ROWS];
} tkn_model_lms_t;

void tkn_model_lms_ready(void);
int tkn_model_lms_run(const int8_t *llr, uint8_t *decision, tkn_model_lms_t *result);
const int8_t *tkn_model_lms_app_values(void);

/* Floating-point layered sum-product and scaled min-sum */
#define TKN_MODEL_FLOAT_SP 0
#define TKN_MODEL_FLOAT_MS 1

typedef struct {
    int success;
    int iterations;
} tkn_model_float_t;

int tkn_model_float_decode(int algorithm, const double *llr, uint8_t *decision,
                           tkn_model_float_t *result);

/* Soft-information builder on byte-per-bit arrays */
void tkn_model_sfb_read_bits(int pair, const uint8_t *bits, int good);
void tkn_model_sfb_bin_values(uint8_t *bins);
const uint8_t *tkn_model_sfb_centre(void);
int tkn_model_sfb_table_llr(uint32_t table_word, int bin);
void tkn_model_sfb_llr_values(uint32_t table_word, int8_t *llr);
int tkn_model_sfb_stat_counts(const uint8_t *decision, int *bits, int *flips);
void tkn_model_sfb_spill_beats(uint64_t *beats);

/* Column blocks of 128-bit DPI vectors, bit k of block j in word 4*j + k/32 */
void tkn_model_blocks_to_bits(const svBitVecVal *blocks, uint8_t *bits);
void tkn_model_bits_to_blocks(const uint8_t *bits, svBitVecVal *blocks);

/* Scrambler, stream words and CRC */
void tkn_model_keystream(int row, int cw, uint8_t *key);
void tkn_model_words_to_bits(const unsigned short *words, uint8_t *bits);
void tkn_model_bits_to_words(const uint8_t *bits, unsigned short *words);
void tkn_model_sector_to_info(const unsigned char *sector, uint8_t *info);
void tkn_model_info_to_sector(const uint8_t *info, unsigned char *sector);
int tkn_model_sector_crc_ok(const unsigned char *sector);

/* Hard read outcome on raw stream bits */
int tkn_model_outcome_bits(const uint8_t *raw, int row, int cw,
                           unsigned char *sector, int *info,
                           uint8_t *decision);

/* Deterministic random numbers */
uint64_t tkn_model_mix(uint64_t x);
uint64_t tkn_model_next(uint64_t *state);
double tkn_model_uniform(uint64_t *state);
double tkn_model_gauss_hash(uint64_t key);

#endif
