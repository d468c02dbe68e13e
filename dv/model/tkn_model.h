/* Takin-ECC reference model */

#ifndef TKN_MODEL_H
#define TKN_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Codeword geometry */
#define TKN_MODEL_N          18560
#define TKN_MODEL_K          16640
#define TKN_MODEL_M          1920
#define TKN_MODEL_Z          128
#define TKN_MODEL_COLS       145
#define TKN_MODEL_ROWS       15
#define TKN_MODEL_SECTOR     2080
#define TKN_MODEL_WORDS      1160
#define TKN_MODEL_PAGE_CWS   8
#define TKN_MODEL_PAGE_WORDS (TKN_MODEL_PAGE_CWS * TKN_MODEL_WORDS)

/* Read outcome kinds (info[0]) */
#define TKN_MODEL_ERASED     0
#define TKN_MODEL_CLEAN      1
#define TKN_MODEL_BF_OK      2
#define TKN_MODEL_BF_FAIL    3

/* Descriptor check reasons */
#define TKN_MODEL_DESC_OPCODE  1
#define TKN_MODEL_DESC_POLICY  2
#define TKN_MODEL_DESC_MASK    4
#define TKN_MODEL_DESC_ADDRESS 8

/* One read-level offset step of the cell model, in mV */
#define TKN_MODEL_DAC_STEP_MV 10.0

/*
 * Outcome info words of tkn_model_read_outcome and tkn_model_bf_blocks:
 * [0] kind, [1] CRC match, [2] iterations, [3] corrected bits,
 * [4] ones count (raw for a read, of the given word for blocks),
 * [5] initial syndrome weight, [6] final syndrome weight,
 * [7] threshold of iteration 1 (0 when no iteration ran).
 * A word whose syndrome is already zero gives kind 1 with 0 iterations.
 */

/* Setup and register mirror */
int tkn_model_init(const char *code_vh_path);
void tkn_model_set_reg(int addr, int value);
int tkn_model_get_reg(int addr);

/* Sector, codeword and channel */
void tkn_model_make_sector(unsigned int seed, unsigned char *sector);
void tkn_model_encode(const unsigned char *sector, int row, int cw,
                      unsigned short *words);
int tkn_model_bsc(unsigned int seed, double rber, unsigned short *words);
int tkn_model_crc32(const svOpenArrayHandle data, int len);
unsigned int tkn_model_crc32_buf(const unsigned char *data, int len);
unsigned int tkn_model_scrambler_word(int row, int cw, int index);

/* Hard decoding */
int tkn_model_read_outcome(const unsigned short *words, int row, int cw,
                           unsigned char *sector, int *info);
int tkn_model_bf_blocks(const svBitVecVal *rx, svBitVecVal *dec, int *info);
int tkn_model_syndrome_weight(const svBitVecVal *cw);

/*
 * Completion record of a codeword whose first step ended with this read,
 * JOB_TAG left 0. Returns the status, or -1 when policy auto sends the
 * codeword to recovery.
 */
int tkn_model_predict_first(const unsigned short *words, int row, int cw,
                            int policy, int reads, int flags,
                            unsigned long long *record);
int tkn_model_desc_check(const unsigned long long *desc, int addr_w);

/*
 * Layered min-sum, bit-exact. llr[n] is the initial APP value of bit n
 * (-63 to +63). Returns 1 on success. info[0] success, [1] iteration
 * count, [2] layers processed, [3] final syndrome weight, [4] 1 when the
 * check after iteration 20 decided the outcome and 0 when every flag was
 * set, [5..7] 0. tkn_model_lms_app gives the final APP values of the last
 * decode, and tkn_model_lms_check_pass its info[4], for callers that decode
 * through another part of the model.
 */
int tkn_model_lms_decode(const char *llr, svBitVecVal *dec, int *info);
void tkn_model_lms_app(char *app);
int tkn_model_lms_check_pass(void);

/*
 * Soft-information builder. Start a sequence, then pass each soft read in
 * read order: pair 0 is the centre read, k a read of pair k, cols the
 * descrambled codeword. A read with good 0 leaves no trace. Bins are 0 to
 * 7, LLRs come from a table register value, the statistics count per bin
 * the bits and the decisions that differ from h and return their sum, and
 * the spill image is 870 beats of 64 bits.
 */
#define TKN_MODEL_SPILL_BEATS 870
#define TKN_MODEL_SPILL_BEATS_PER_COL 6

void tkn_model_sfb_start(void);
void tkn_model_sfb_read(int pair, const svBitVecVal *cols, int good);
void tkn_model_sfb_bins(char *bins);
void tkn_model_sfb_llr(unsigned int table_word, char *llr);
int tkn_model_sfb_stats(const svBitVecVal *dec, int *bits, int *flips);
void tkn_model_sfb_spill(unsigned long long *beats);

/*
 * TLC cell model. The three pages of a row share its cells, so the chosen
 * RBER holds once every TLC page of the row is programmed; a page read while
 * the others are still erased sees fewer errors. tkn_model_tlc_fill_row
 * programs all three with random codewords, and a later program of one page
 * replaces only that page's bits.
 */
void tkn_model_tlc_config(double retention, double dose, unsigned int seed);
void tkn_model_tlc_reset(void);
void tkn_model_tlc_program(int die, int row, int ptype,
                           const unsigned short *words);
void tkn_model_tlc_fill_row(int die, int row, unsigned int seed);
int tkn_model_tlc_read(int die, int row, int ptype, const char *offsets,
                       int cw, unsigned short *words);
double tkn_model_tlc_rber(int die, int row, int ptype, const char *offsets);
double tkn_model_tlc_expected_rber(int ptype, const char *offsets);
int tkn_model_tlc_set_rber(double target);
double tkn_model_tlc_retention(void);
int tkn_model_tlc_gray(int state);
int tkn_model_tlc_ideal_bit(int state, int ptype);

#ifdef __cplusplus
}
#endif

#endif
