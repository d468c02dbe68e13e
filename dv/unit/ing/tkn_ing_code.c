/* Ingest testbench access to the code library */

#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include "svdpi.h"
#include "tkn_code.h"

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

#define N_BITS   18560
#define K_BITS   16640
#define M_BITS   1920
#define Z        128
#define COLS     145
#define ROWS     15

static tkn_code_t code;
static int row_last_shift[ROWS];
static int code_loaded;

static uint64_t mix64(uint64_t x)
{
    x += 0x9E3779B97F4A7C15ull;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    return x ^ (x >> 31);
}

static void bits_to_blocks(const uint8_t *bits, int count, svBitVecVal *blocks)
{
    memset(blocks, 0, sizeof(svBitVecVal) * (size_t)(count / 32));
    for (int n = 0; n < count; n++)
        if (bits[n])
            blocks[n / 32] |= (svBitVecVal)1u << (n % 32);
}

static void blocks_to_bits(const svBitVecVal *blocks, int count, uint8_t *bits)
{
    for (int n = 0; n < count; n++)
        bits[n] = (uint8_t)((blocks[n / 32] >> (n % 32)) & 1u);
}

/*
 * Load the code and find the shift of each row's last column. Bit 0 of
 * column block j meets check r of row i where (r + s) mod 128 = 0, so the
 * syndrome of that unit vector gives s = (128 - r) mod 128.
 */
DPI_EXPORT int ing_code_load(const char *path)
{
    static uint8_t bits[N_BITS];
    static uint8_t syn[M_BITS];

    if (tkn_code_load(path, &code) != 0) {
        fprintf(stderr, "ing_code_load: cannot load %s\n", path);
        return -1;
    }
    for (int i = 0; i < ROWS; i++)
        row_last_shift[i] = -1;
    for (int j = 0; j < COLS; j++) {
        memset(bits, 0, sizeof bits);
        bits[Z * j] = 1;
        tkn_code_syndrome(&code, bits, syn);
        for (int c = 0; c < M_BITS; c++)
            if (syn[c])
                row_last_shift[c / Z] = (Z - c % Z) % Z;
    }
    for (int i = 0; i < ROWS; i++) {
        if (row_last_shift[i] < 0) {
            fprintf(stderr, "ing_code_load: row %d has no column\n", i);
            return -1;
        }
    }
    code_loaded = 1;
    return 0;
}

DPI_EXPORT int ing_code_last_shift(int row)
{
    if (!code_loaded || row < 0 || row >= ROWS)
        return -1;
    return row_last_shift[row];
}

/* Encode random information bits drawn from the seed */
DPI_EXPORT void ing_code_codeword(unsigned int seed, svBitVecVal *blocks)
{
    static uint8_t info[K_BITS];
    static uint8_t word[N_BITS];
    uint64_t state = mix64((uint64_t)seed * 0x2545F4914F6CDD1Dull + 1u);

    for (int n = 0; n < K_BITS; n += 64) {
        uint64_t r = mix64(state++);
        for (int b = 0; b < 64 && n + b < K_BITS; b++)
            info[n + b] = (uint8_t)((r >> b) & 1u);
    }
    tkn_code_encode(&code, info, word);
    bits_to_blocks(word, N_BITS, blocks);
}

/* Syndrome in the specification's order: check r of row i in rows[i][r] */
DPI_EXPORT void ing_code_syndrome(const svBitVecVal *blocks, svBitVecVal *rows)
{
    static uint8_t word[N_BITS];
    static uint8_t syn[M_BITS];

    blocks_to_bits(blocks, N_BITS, word);
    tkn_code_syndrome(&code, word, syn);
    bits_to_blocks(syn, M_BITS, rows);
}
