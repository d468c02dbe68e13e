/* Takin-ECC model soft-information builder */

#include <stdio.h>
#include <string.h>
#include "tkn_model_int.h"

#define SFB_LEVEL_TOP   3
#define SFB_PAIRS       3
#define SFB_BIN_BITS    3
#define SFB_BEAT_BITS   64
#define SFB_NIBBLE_SIGN 0x8u
#define SFB_NIBBLE_MAG  0x7u
#define SFB_KNEE        3

static uint8_t sfb_h[TKN_MODEL_N];
static uint8_t sfb_level[TKN_MODEL_N];

void tkn_model_sfb_start(void)
{
    memset(sfb_h, 0, sizeof sfb_h);
    memset(sfb_level, SFB_LEVEL_TOP, sizeof sfb_level);
}

/*
 * Merge one descrambled read. The centre read sets h and the top level; an
 * offset read of pair k lowers the level of each bit that disagrees with h
 * to k - 1. A read not delivered intact is dropped whole.
 */
void tkn_model_sfb_read_bits(int pair, const uint8_t *bits, int good)
{
    if (!good)
        return;
    if (pair == 0) {
        for (int n = 0; n < TKN_MODEL_N; n++)
            sfb_h[n] = bits[n] & 1u;
        memset(sfb_level, SFB_LEVEL_TOP, sizeof sfb_level);
        return;
    }
    if (pair < 1 || pair > SFB_PAIRS) {
        fprintf(stderr, "tkn_model: soft read with pair %d ignored\n", pair);
        return;
    }
    for (int n = 0; n < TKN_MODEL_N; n++)
        if ((bits[n] & 1u) != sfb_h[n] && sfb_level[n] > pair - 1)
            sfb_level[n] = (uint8_t)(pair - 1);
}

void tkn_model_sfb_bin_values(uint8_t *bins)
{
    for (int n = 0; n < TKN_MODEL_N; n++)
        bins[n] = (uint8_t)(4 * sfb_h[n] + sfb_level[n]);
}

const uint8_t *tkn_model_sfb_centre(void)
{
    return sfb_h;
}

/*
 * Map bins through a table register, bin b in bits 4b+3 to 4b, sign-magnitude.
 * Magnitudes above 3 step by 2, so the entries 0 to 7 give 0, 1, 2, 3, 5, 7,
 * 9 and 11: the unreliable bins keep unit steps and the reliable ones reach 11.
 */
int tkn_model_sfb_table_llr(uint32_t table_word, int bin)
{
    uint32_t nibble = (table_word >> (4 * (bin & 7))) & 0xFu;
    int entry = (int)(nibble & SFB_NIBBLE_MAG);
    int magnitude = entry > SFB_KNEE ? 2 * entry - SFB_KNEE : entry;

    return (nibble & SFB_NIBBLE_SIGN) ? -magnitude : magnitude;
}

void tkn_model_sfb_llr_values(uint32_t table_word, int8_t *llr)
{
    for (int n = 0; n < TKN_MODEL_N; n++)
        llr[n] = (int8_t)tkn_model_sfb_table_llr(table_word, 4 * sfb_h[n] + sfb_level[n]);
}

/* Count bits and decisions that differ from h, per bin */
int tkn_model_sfb_stat_counts(const uint8_t *decision, int *bits, int *flips)
{
    int corrected = 0;

    for (int b = 0; b < 8; b++) {
        bits[b] = 0;
        flips[b] = 0;
    }
    for (int n = 0; n < TKN_MODEL_N; n++) {
        int bin = 4 * sfb_h[n] + sfb_level[n];
        int flip = (decision[n] & 1u) != sfb_h[n];
        bits[bin]++;
        flips[bin] += flip;
        corrected += flip;
    }
    return corrected;
}

/* Pack the bins of each column into six 64-bit beats, bit k at 3k */
void tkn_model_sfb_spill_beats(uint64_t *beats)
{
    memset(beats, 0, TKN_MODEL_SPILL_BEATS * sizeof *beats);
    for (int n = 0; n < TKN_MODEL_N; n++) {
        int j = n / TKN_MODEL_Z;
        int k = n % TKN_MODEL_Z;
        uint64_t bin = (uint64_t)(4 * sfb_h[n] + sfb_level[n]);
        for (int t = 0; t < SFB_BIN_BITS; t++) {
            int position = SFB_BIN_BITS * k + t;
            uint64_t *beat = &beats[TKN_MODEL_SPILL_BEATS_PER_COL * j + position / SFB_BEAT_BITS];
            *beat |= ((bin >> t) & 1u) << (position % SFB_BEAT_BITS);
        }
    }
}

void tkn_model_sfb_read(int pair, const svBitVecVal *cols, int good)
{
    static uint8_t bits[TKN_MODEL_N];

    if (!good)
        return;
    tkn_model_blocks_to_bits(cols, bits);
    tkn_model_sfb_read_bits(pair, bits, good);
}

void tkn_model_sfb_bins(char *bins)
{
    for (int n = 0; n < TKN_MODEL_N; n++)
        bins[n] = (char)(4 * sfb_h[n] + sfb_level[n]);
}

void tkn_model_sfb_llr(unsigned int table_word, char *llr)
{
    for (int n = 0; n < TKN_MODEL_N; n++)
        llr[n] = (char)tkn_model_sfb_table_llr(table_word, 4 * sfb_h[n] + sfb_level[n]);
}

int tkn_model_sfb_stats(const svBitVecVal *dec, int *bits, int *flips)
{
    static uint8_t decision[TKN_MODEL_N];

    tkn_model_blocks_to_bits(dec, decision);
    return tkn_model_sfb_stat_counts(decision, bits, flips);
}

void tkn_model_sfb_spill(unsigned long long *beats)
{
    static uint64_t image[TKN_MODEL_SPILL_BEATS];

    tkn_model_sfb_spill_beats(image);
    for (int b = 0; b < TKN_MODEL_SPILL_BEATS; b++)
        beats[b] = (unsigned long long)image[b];
}
