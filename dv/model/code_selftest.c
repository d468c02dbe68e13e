/* QC-LDPC code self-test */

#define _POSIX_C_SOURCE 200809L

#include "tkn_code.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#define WORDS 100
#define MIN_GIRTH 6

static int passed;
static int failed;
static uint64_t rng_state = 0x9e3779b97f4a7c15ULL;

static void result(int ok, const char *name, const char *detail)
{
    if (ok)
        passed++;
    else
        failed++;
    printf("%s %s%s%s\n", ok ? "PASS" : "FAIL", name, detail && *detail ? ": " : "", detail ? detail : "");
    fflush(stdout);
}

static uint32_t random32(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (uint32_t)(rng_state >> 16);
}

static int weight(const uint8_t *bits, int count)
{
    int total = 0;
    int k;

    for (k = 0; k < count; k++)
        total += bits[k];
    return total;
}

static char *read_text(const char *path)
{
    FILE *f = fopen(path, "rb");
    char *text = NULL;
    long size;

    if (!f)
        return NULL;
    if (fseek(f, 0, SEEK_END) == 0 && (size = ftell(f)) >= 0 && fseek(f, 0, SEEK_SET) == 0) {
        text = malloc((size_t)size + 1);
        if (text && fread(text, 1, (size_t)size, f) == (size_t)size) {
            text[size] = '\0';
        } else {
            free(text);
            text = NULL;
        }
    }
    fclose(f);
    return text;
}

/* Write a broken copy of the include and expect the loader to refuse it */
static void expect_refused(const char *dir, const char *name, const char *text)
{
    char path[4096];
    tkn_code_t *code = malloc(sizeof(*code));
    int fd;
    FILE *f;
    int loaded;

    snprintf(path, sizeof(path), "%s/tkn_code_XXXXXX", dir);
    fd = mkstemp(path);
    if (fd < 0 || !code) {
        result(0, name, "cannot create a scratch file");
        free(code);
        return;
    }
    f = fdopen(fd, "wb");
    if (!f || fputs(text, f) < 0 || fclose(f) != 0) {
        result(0, name, "cannot write the scratch file");
        unlink(path);
        free(code);
        return;
    }
    printf("  loading %s, an error is expected\n", name);
    fflush(stdout);
    loaded = tkn_code_load(path, code);
    unlink(path);
    free(code);
    result(loaded != 0, name, loaded ? "" : "loader accepted it");
}

/* Cut the statement that defines name */
static char *without_statement(const char *text, const char *name)
{
    const char *at = strstr(text, name);
    const char *start;
    const char *end;
    char *out;

    if (!at)
        return NULL;
    start = at;
    while (start > text && strncmp(start, "localparam", 10) != 0)
        start--;
    end = strchr(at, ';');
    if (!end)
        return NULL;
    out = malloc(strlen(text) + 1);
    if (!out)
        return NULL;
    memcpy(out, text, (size_t)(start - text));
    strcpy(out + (start - text), end + 1);
    return out;
}

/* Drop the first element after the definition of name */
static char *short_table(const char *text, const char *name, const char *element)
{
    const char *at = strstr(text, name);
    const char *hit;
    char *out;

    if (!at || !(hit = strstr(at, element)))
        return NULL;
    out = malloc(strlen(text) + 1);
    if (!out)
        return NULL;
    memcpy(out, text, (size_t)(hit - text));
    strcpy(out + (hit - text), hit + strlen(element));
    return out;
}

static void loader_tests(const char *path, const char *dir)
{
    char *text = read_text(path);
    char *broken;

    if (!text) {
        result(0, "loader rejects broken files", "cannot read the include");
        return;
    }

    /* Unparsed line */
    broken = malloc(strlen(text) + 32);
    if (broken) {
        strcpy(broken, text);
        strcat(broken, "\nwire stray;\n");
        expect_refused(dir, "file with a stray statement", broken);
    } else {
        result(0, "file with a stray statement", "out of memory");
    }
    free(broken);

    /* Missing table */
    broken = without_statement(text, "TKN_CODE_COL_DELTA =");
    if (broken)
        expect_refused(dir, "file without TKN_CODE_COL_DELTA", broken);
    else
        result(0, "file without TKN_CODE_COL_DELTA", "table not found in the include");
    free(broken);

    /* Table one element short */
    broken = short_table(text, "TKN_CODE_COL_WEIGHT =", "3'd4, ");
    if (broken)
        expect_refused(dir, "file with a short TKN_CODE_COL_WEIGHT", broken);
    else
        result(0, "file with a short TKN_CODE_COL_WEIGHT", "element not found in the include");
    free(broken);

    free(text);
}

/* Break one rule in a copy and expect the check to name it */
static void expect_rejected(const tkn_code_t *code, const char *name, const char *words)
{
    char msg[256];
    int status = tkn_code_check(code, msg, sizeof(msg));
    char detail[320];

    if (status == 0) {
        result(0, name, "check accepted it");
    } else {
        snprintf(detail, sizeof(detail), "%s", msg);
        result(strstr(msg, words) != NULL, name, detail);
    }
}

static void check_tests(const tkn_code_t *code)
{
    tkn_code_t *copy = malloc(sizeof(*copy));
    int r1 = -1;
    int r2 = -1;
    int c1 = -1;
    int c2 = -1;
    int i, j, k;
    int girth;
    char detail[128];

    if (!copy) {
        result(0, "check rejects broken tables", "out of memory");
        return;
    }

    /* Rotation off by one */
    *copy = *code;
    copy->col_delta[5][1] = (copy->col_delta[5][1] + 1) % TKN_CODE_Z;
    expect_rejected(copy, "wrong syndrome rotation", "rotation");

    /* Layer mask bit lost */
    *copy = *code;
    copy->col_layer_mask[17] &= copy->col_layer_mask[17] - 1;
    expect_rejected(copy, "wrong layer mask", "layer mask");

    /* Layer order swapped with its neighbour */
    *copy = *code;
    copy->layer_order[0] = code->layer_order[1];
    copy->layer_order[1] = code->layer_order[0];
    expect_rejected(copy, "inconsistent layer order", "layer");

    /* Row degree maximum misreported */
    *copy = *code;
    copy->max_row_deg++;
    expect_rejected(copy, "wrong maximum row degree", "maximum row degree");

    /* Two columns made to close a 4-cycle */
    for (j = 0; j < TKN_CODE_INFO_COLS && c2 < 0; j++) {
        for (k = 1; k < TKN_CODE_INFO_COLS && c2 < 0; k++) {
            if (j == k || code->shift[code->col_row[j][0]][k] < 0 || code->shift[code->col_row[j][1]][k] < 0)
                continue;
            r1 = code->col_row[j][0];
            r2 = code->col_row[j][1];
            c1 = j;
            c2 = k;
        }
    }
    if (c2 < 0) {
        result(0, "4-cycle found", "no two columns share two rows");
        free(copy);
        return;
    }
    *copy = *code;
    copy->shift[r2][c2] = ((code->shift[r1][c2] - code->shift[r1][c1] + code->shift[r2][c1]) % TKN_CODE_Z +
                           TKN_CODE_Z) % TKN_CODE_Z;
    for (i = 0; i < TKN_CODE_MAX_COL_DEG; i++)
        if (copy->col_row[c2][i] == r2)
            copy->col_shift[c2][i] = copy->shift[r2][c2];
    expect_rejected(copy, "4-cycle found", "4-cycle");
    girth = tkn_code_girth(copy);
    snprintf(detail, sizeof(detail), "girth %d", girth);
    result(girth == 4, "girth with a 4-cycle is 4", detail);
    free(copy);
}

int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : "rtl/include/tkn_code.vh";
    const char *dir = argc > 2 ? argv[2] : (getenv("TMPDIR") ? getenv("TMPDIR") : "/tmp");
    tkn_code_t *code = malloc(sizeof(*code));
    uint8_t *info = malloc(TKN_CODE_K);
    uint8_t *word = malloc(TKN_CODE_N);
    uint8_t *syndrome = malloc(TKN_CODE_M);
    char msg[256];
    char detail[256];
    int girth;
    int w, k;
    int bad_syndrome = 0;
    int bad_info = 0;
    int bad_flip = 0;

    if (!code || !info || !word || !syndrome) {
        result(0, "setup", "out of memory");
        printf("%d passed, %d failed\n", passed, failed);
        return 1;
    }

    /* Load and check */
    printf("loading %s\n", path);
    fflush(stdout);
    if (tkn_code_load(path, code) != 0) {
        result(0, "load the include", "see the error above");
        printf("%d passed, %d failed\n", passed, failed);
        return 1;
    }
    result(1, "load the include", "");
    result(tkn_code_check(code, msg, sizeof(msg)) == 0, "structure check", msg);

    printf("computing the girth\n");
    fflush(stdout);
    girth = tkn_code_girth(code);
    snprintf(detail, sizeof(detail), "girth %d", girth);
    result(girth >= MIN_GIRTH, "girth at least 6", detail);

    /* Zero word */
    memset(word, 0, TKN_CODE_N);
    tkn_code_syndrome(code, word, syndrome);
    result(weight(syndrome, TKN_CODE_M) == 0, "zero word has a zero syndrome", "");

    /* Random words and single flips */
    for (w = 0; w < WORDS; w++) {
        int bit;
        int col;
        int got;

        for (k = 0; k < TKN_CODE_K; k++)
            info[k] = (uint8_t)(random32() & 1);
        tkn_code_encode(code, info, word);
        if (memcmp(word, info, TKN_CODE_K) != 0)
            bad_info++;
        tkn_code_syndrome(code, word, syndrome);
        if (weight(syndrome, TKN_CODE_M) != 0)
            bad_syndrome++;

        /* One flipped bit shows in every row of its column */
        bit = (int)(random32() % TKN_CODE_N);
        col = bit / TKN_CODE_Z;
        word[bit] ^= 1;
        tkn_code_syndrome(code, word, syndrome);
        got = weight(syndrome, TKN_CODE_M);
        if (got != code->col_weight[col])
            bad_flip++;
        if ((w + 1) % 25 == 0) {
            printf("  %d words encoded\n", w + 1);
            fflush(stdout);
        }
    }
    snprintf(detail, sizeof(detail), "%d of %d words with a nonzero syndrome", bad_syndrome, WORDS);
    result(bad_syndrome == 0, "encoded words have zero syndromes", detail);
    snprintf(detail, sizeof(detail), "%d of %d words changed", bad_info, WORDS);
    result(bad_info == 0, "encoder is systematic", detail);
    snprintf(detail, sizeof(detail), "%d of %d flips with a wrong syndrome weight", bad_flip, WORDS);
    result(bad_flip == 0, "single flips give column-weight syndromes", detail);

    /* Broken inputs */
    check_tests(code);
    loader_tests(path, dir);

    free(code);
    free(info);
    free(word);
    free(syndrome);
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
