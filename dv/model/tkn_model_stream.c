/* Takin-ECC model scrambler, stream words and CRC */

#include <math.h>
#include <string.h>
#include <zlib.h>
#include "tkn_model_int.h"

#define LFSR_MASK     0x7FFFFFFFu
#define LFSR_FILL     0xBu
#define ROW_MASK      0xFFFFFFu
#define CW_INDEX_MASK 0x7u

/* Run the x^31 + x^28 + 1 keystream for one codeword */
void tkn_model_keystream(int row, int cw, uint8_t *key)
{
    uint32_t state = (((uint32_t)cw & CW_INDEX_MASK) << 28) |
                     (((uint32_t)row & ROW_MASK) << 4) | LFSR_FILL;

    for (int n = 0; n < TKN_MODEL_N; n++) {
        uint32_t out = (state >> 30) & 1u;
        uint32_t feedback = out ^ ((state >> 27) & 1u);
        key[n] = (uint8_t)out;
        state = ((state << 1) | feedback) & LFSR_MASK;
    }
}

unsigned int tkn_model_scrambler_word(int row, int cw, int index)
{
    static uint8_t key[TKN_MODEL_N];
    unsigned int word = 0;

    if (index < 0 || index >= TKN_MODEL_WORDS)
        return 0;
    tkn_model_keystream(row, cw, key);
    for (int t = 0; t < 16; t++)
        word |= (unsigned int)key[16 * index + t] << t;
    return word;
}

/* Pack codeword bits into 16-bit stream words, bit 16*w + t in tdata[t] */
void tkn_model_words_to_bits(const unsigned short *words, uint8_t *bits)
{
    for (int w = 0; w < TKN_MODEL_WORDS; w++)
        for (int t = 0; t < 16; t++)
            bits[16 * w + t] = (uint8_t)((words[w] >> t) & 1u);
}

void tkn_model_bits_to_words(const uint8_t *bits, unsigned short *words)
{
    for (int w = 0; w < TKN_MODEL_WORDS; w++) {
        unsigned int word = 0;
        for (int t = 0; t < 16; t++)
            word |= (unsigned int)(bits[16 * w + t] & 1u) << t;
        words[w] = (unsigned short)word;
    }
}

/* Map sector bytes to information bits, least significant bit first */
void tkn_model_sector_to_info(const unsigned char *sector, uint8_t *info)
{
    for (int b = 0; b < TKN_MODEL_SECTOR; b++)
        for (int i = 0; i < 8; i++)
            info[8 * b + i] = (uint8_t)((sector[b] >> i) & 1u);
}

void tkn_model_info_to_sector(const uint8_t *info, unsigned char *sector)
{
    for (int b = 0; b < TKN_MODEL_SECTOR; b++) {
        unsigned int byte = 0;
        for (int i = 0; i < 8; i++)
            byte |= (unsigned int)(info[8 * b + i] & 1u) << i;
        sector[b] = (unsigned char)byte;
    }
}

unsigned int tkn_model_crc32_buf(const unsigned char *data, int len)
{
    if (len <= 0)
        return 0;
    return (unsigned int)crc32(0L, data, (uInt)len);
}

/* Compare the CRC of bytes 0 to 2075 with metadata bytes 28 to 31 */
int tkn_model_sector_crc_ok(const unsigned char *sector)
{
    unsigned int crc = tkn_model_crc32_buf(sector, TKN_MODEL_SECTOR - 4);
    unsigned int stored = (unsigned int)sector[TKN_MODEL_SECTOR - 4] |
                          ((unsigned int)sector[TKN_MODEL_SECTOR - 3] << 8) |
                          ((unsigned int)sector[TKN_MODEL_SECTOR - 2] << 16) |
                          ((unsigned int)sector[TKN_MODEL_SECTOR - 1] << 24);
    return crc == stored;
}

/* Mix bits with splitmix64 */
uint64_t tkn_model_mix(uint64_t x)
{
    x += 0x9E3779B97F4A7C15ull;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    return x ^ (x >> 31);
}

uint64_t tkn_model_next(uint64_t *state)
{
    *state += 0x9E3779B97F4A7C15ull;
    return tkn_model_mix(*state);
}

double tkn_model_uniform(uint64_t *state)
{
    return (double)(tkn_model_next(state) >> 11) * (1.0 / 9007199254740992.0);
}

/* Draw a standard normal value that depends only on the key */
double tkn_model_gauss_hash(uint64_t key)
{
    uint64_t a = tkn_model_mix(key);
    uint64_t b = tkn_model_mix(a ^ 0xD1B54A32D192ED03ull);
    double u1 = ((double)(a >> 11) + 0.5) * (1.0 / 9007199254740992.0);
    double u2 = (double)(b >> 11) * (1.0 / 9007199254740992.0);

    return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}
