/* QC-LDPC code library */

#include "tkn_code.h"

#include <ctype.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NAME_LEN 64
#define MAX_PARAMS 128
#define MAX_LITERAL_W 64
#define MIDDLE_ROW 7

enum { TOK_END, TOK_IDENT, TOK_NUMBER, TOK_SIZED, TOK_PUNCT };

typedef struct {
    int kind;
    int line;
    char text[NAME_LEN];
    long long value;
    int width;
} token_t;

typedef struct {
    char name[NAME_LEN];
    int line;
    int is_vector;
    long long value;
    int width;
    uint8_t *bits;
} param_t;

typedef struct {
    const char *path;
    const char *text;
    size_t pos;
    int line;
    token_t tok;
    int failed;
    param_t params[MAX_PARAMS];
    int count;
} parser_t;

static void fail(parser_t *p, int line, const char *fmt, ...)
{
    va_list ap;

    if (p->failed)
        return;
    p->failed = 1;
    if (line > 0)
        fprintf(stderr, "%s:%d: ", p->path, line);
    else
        fprintf(stderr, "%s: ", p->path);
    va_start(ap, fmt);
    vfprintf(stderr, fmt, ap);
    va_end(ap);
    fputc('\n', stderr);
}

/* Lexer */

static int digit_value(int ch)
{
    if (ch >= '0' && ch <= '9')
        return ch - '0';
    if (ch >= 'a' && ch <= 'f')
        return ch - 'a' + 10;
    if (ch >= 'A' && ch <= 'F')
        return ch - 'A' + 10;
    return -1;
}

static void skip_space(parser_t *p)
{
    const char *t = p->text;

    for (;;) {
        if (t[p->pos] == '\n') {
            p->line++;
            p->pos++;
        } else if (isspace((unsigned char)t[p->pos])) {
            p->pos++;
        } else if (t[p->pos] == '/' && t[p->pos + 1] == '/') {
            while (t[p->pos] && t[p->pos] != '\n')
                p->pos++;
        } else if (t[p->pos] == '/' && t[p->pos + 1] == '*') {
            int start = p->line;

            p->pos += 2;
            while (t[p->pos] && !(t[p->pos] == '*' && t[p->pos + 1] == '/')) {
                if (t[p->pos] == '\n')
                    p->line++;
                p->pos++;
            }
            if (!t[p->pos]) {
                fail(p, start, "unterminated block comment");
                return;
            }
            p->pos += 2;
        } else {
            return;
        }
    }
}

static void lex_sized(parser_t *p, long long width)
{
    const char *t = p->text;
    int base;
    int digits = 0;
    unsigned long long value = 0;
    int overflow = 0;

    p->pos++;
    switch (tolower((unsigned char)t[p->pos])) {
    case 'd': base = 10; break;
    case 'h': base = 16; break;
    case 'b': base = 2; break;
    default:
        fail(p, p->line, "unsupported literal base '%c'", t[p->pos]);
        return;
    }
    p->pos++;
    for (;;) {
        int d = digit_value((unsigned char)t[p->pos]);

        if (t[p->pos] == '_') {
            p->pos++;
            continue;
        }
        if (d < 0 || d >= base)
            break;
        if (value > (~0ULL - (unsigned long long)d) / (unsigned long long)base)
            overflow = 1;
        value = value * (unsigned long long)base + (unsigned long long)d;
        digits++;
        p->pos++;
    }
    if (isalnum((unsigned char)t[p->pos])) {
        fail(p, p->line, "bad digit '%c' in literal", t[p->pos]);
        return;
    }
    if (!digits) {
        fail(p, p->line, "literal without digits");
        return;
    }
    if (width < 1 || width > MAX_LITERAL_W) {
        fail(p, p->line, "literal width %lld outside 1 to %d", width, MAX_LITERAL_W);
        return;
    }
    if (overflow || (width < 64 && (value >> width) != 0)) {
        fail(p, p->line, "literal value does not fit in %lld bits", width);
        return;
    }
    p->tok.kind = TOK_SIZED;
    p->tok.width = (int)width;
    p->tok.value = (long long)value;
}

static void next(parser_t *p)
{
    const char *t = p->text;
    char ch;

    skip_space(p);
    memset(&p->tok, 0, sizeof(p->tok));
    p->tok.line = p->line;
    if (p->failed) {
        p->tok.kind = TOK_END;
        return;
    }
    ch = t[p->pos];
    if (!ch) {
        p->tok.kind = TOK_END;
    } else if (isalpha((unsigned char)ch) || ch == '_') {
        size_t n = 0;

        while (isalnum((unsigned char)t[p->pos]) || t[p->pos] == '_') {
            if (n + 1 >= NAME_LEN) {
                fail(p, p->line, "identifier too long");
                return;
            }
            p->tok.text[n++] = t[p->pos++];
        }
        p->tok.kind = TOK_IDENT;
    } else if (isdigit((unsigned char)ch)) {
        long long value = 0;

        while (isdigit((unsigned char)t[p->pos]) || t[p->pos] == '_') {
            if (t[p->pos] != '_') {
                if (value > 100000000)
                    fail(p, p->line, "number too large");
                value = value * 10 + (t[p->pos] - '0');
            }
            p->pos++;
        }
        if (t[p->pos] == '\'') {
            lex_sized(p, value);
        } else if (isalpha((unsigned char)t[p->pos])) {
            fail(p, p->line, "bad number");
        } else {
            p->tok.kind = TOK_NUMBER;
            p->tok.value = value;
        }
    } else if (strchr("[]:=;{},+-*()", ch)) {
        p->tok.kind = TOK_PUNCT;
        p->tok.text[0] = ch;
        p->pos++;
    } else {
        fail(p, p->line, "unexpected character '%c'", ch);
        p->tok.kind = TOK_END;
    }
}

static int is_punct(const parser_t *p, char ch)
{
    return p->tok.kind == TOK_PUNCT && p->tok.text[0] == ch;
}

static int is_word(const parser_t *p, const char *word)
{
    return p->tok.kind == TOK_IDENT && strcmp(p->tok.text, word) == 0;
}

static void expect(parser_t *p, char ch)
{
    if (!is_punct(p, ch)) {
        fail(p, p->tok.line, "expected '%c'", ch);
        return;
    }
    next(p);
}

/* Parameters */

static param_t *find_param(parser_t *p, const char *name)
{
    int k;

    for (k = 0; k < p->count; k++)
        if (strcmp(p->params[k].name, name) == 0)
            return &p->params[k];
    return NULL;
}

static long long parse_expr(parser_t *p);

static long long parse_factor(parser_t *p)
{
    long long value = 0;

    if (p->tok.kind == TOK_NUMBER) {
        value = p->tok.value;
        next(p);
    } else if (p->tok.kind == TOK_IDENT) {
        param_t *param = find_param(p, p->tok.text);

        if (!param || param->is_vector)
            fail(p, p->tok.line, "'%s' is not an integer parameter defined above", p->tok.text);
        else
            value = param->value;
        next(p);
    } else if (is_punct(p, '(')) {
        next(p);
        value = parse_expr(p);
        expect(p, ')');
    } else if (is_punct(p, '-')) {
        next(p);
        value = -parse_factor(p);
    } else {
        fail(p, p->tok.line, "expected a number or parameter");
    }
    return value;
}

static long long parse_term(parser_t *p)
{
    long long value = parse_factor(p);

    while (!p->failed && is_punct(p, '*')) {
        long long rhs;

        next(p);
        rhs = parse_factor(p);
        if (llabs(value) > 100000000 || llabs(rhs) > 100000000)
            fail(p, p->tok.line, "expression out of range");
        else
            value *= rhs;
    }
    return value;
}

static long long parse_expr(parser_t *p)
{
    long long value = parse_term(p);

    while (!p->failed && (is_punct(p, '+') || is_punct(p, '-'))) {
        int minus = is_punct(p, '-');
        long long rhs;

        next(p);
        rhs = parse_term(p);
        value = minus ? value - rhs : value + rhs;
    }
    return value;
}

/* Concatenation of sized literals, first element in the top bits */
static void parse_vector_value(parser_t *p, param_t *param)
{
    int used = 0;
    int line = p->tok.line;
    int braced = is_punct(p, '{');
    int *widths = NULL;
    long long *values = NULL;
    int n = 0;
    int cap = 0;
    int k;

    if (braced)
        next(p);
    for (;;) {
        if (p->tok.kind != TOK_SIZED) {
            fail(p, p->tok.line, "expected a sized literal");
            break;
        }
        if (n == cap) {
            int *w2;
            long long *v2;

            cap = cap ? 2 * cap : 256;
            w2 = realloc(widths, (size_t)cap * sizeof(*widths));
            v2 = realloc(values, (size_t)cap * sizeof(*values));
            if (!w2 || !v2) {
                free(w2 ? w2 : widths);
                free(v2 ? v2 : values);
                fail(p, p->tok.line, "out of memory");
                return;
            }
            widths = w2;
            values = v2;
        }
        widths[n] = p->tok.width;
        values[n] = p->tok.value;
        used += p->tok.width;
        n++;
        next(p);
        if (!braced || !is_punct(p, ','))
            break;
        next(p);
    }
    if (braced && !p->failed)
        expect(p, '}');

    if (!p->failed && used != param->width)
        fail(p, line, "'%s' holds %d bits, declared %d", param->name, used, param->width);
    if (!p->failed) {
        int bit = used;

        param->bits = calloc((size_t)param->width, 1);
        if (!param->bits) {
            fail(p, line, "out of memory");
        } else {
            for (k = 0; k < n; k++) {
                int b;

                bit -= widths[k];
                for (b = 0; b < widths[k]; b++)
                    param->bits[bit + b] = (uint8_t)(((unsigned long long)values[k] >> b) & 1);
            }
        }
    }
    free(widths);
    free(values);
}

static void parse_localparam(parser_t *p)
{
    param_t *param;
    int line = p->tok.line;
    int is_vector = 0;
    long long msb = 0;
    long long lsb = 0;

    next(p);
    if (is_word(p, "integer")) {
        next(p);
    } else if (is_punct(p, '[')) {
        next(p);
        msb = parse_expr(p);
        expect(p, ':');
        lsb = parse_expr(p);
        expect(p, ']');
        is_vector = 1;
        if (!p->failed && (lsb != 0 || msb < 0 || msb >= 1 << 20))
            fail(p, line, "range [%lld:%lld] not supported", msb, lsb);
    }
    if (p->failed)
        return;
    if (p->tok.kind != TOK_IDENT) {
        fail(p, p->tok.line, "expected a parameter name");
        return;
    }
    if (find_param(p, p->tok.text)) {
        fail(p, p->tok.line, "'%s' defined twice", p->tok.text);
        return;
    }
    if (p->count == MAX_PARAMS) {
        fail(p, p->tok.line, "too many parameters");
        return;
    }
    param = &p->params[p->count];
    memset(param, 0, sizeof(*param));
    strcpy(param->name, p->tok.text);
    param->line = line;
    param->is_vector = is_vector;
    param->width = (int)(msb + 1);
    next(p);
    expect(p, '=');
    if (p->failed)
        return;
    if (is_vector)
        parse_vector_value(p, param);
    else
        param->value = parse_expr(p);
    expect(p, ';');
    p->count++;
}

static void free_params(parser_t *p)
{
    int k;

    for (k = 0; k < p->count; k++)
        free(p->params[k].bits);
    p->count = 0;
}

static int get_int(parser_t *p, const char *name, int low, int high)
{
    param_t *param = find_param(p, name);

    if (!param) {
        fail(p, 0, "missing parameter %s", name);
        return 0;
    }
    if (param->is_vector) {
        fail(p, param->line, "%s must be an integer", name);
        return 0;
    }
    if (param->value < low || param->value > high) {
        fail(p, param->line, "%s = %lld, expected %d to %d", name, param->value, low, high);
        return 0;
    }
    return (int)param->value;
}

static void get_table(parser_t *p, const char *name, int count, int width, int *out)
{
    param_t *param = find_param(p, name);
    int k;
    int b;

    if (p->failed)
        return;
    if (!param) {
        fail(p, 0, "missing table %s", name);
        return;
    }
    if (!param->is_vector || param->width != count * width) {
        fail(p, param->line, "%s must be %d elements of %d bits", name, count, width);
        return;
    }
    for (k = 0; k < count; k++) {
        int value = 0;

        for (b = 0; b < width; b++)
            value |= param->bits[k * width + b] << b;
        out[k] = value;
    }
}

static char *read_file(const char *path)
{
    FILE *f = fopen(path, "rb");
    char *text;
    long size;

    if (!f)
        return NULL;
    if (fseek(f, 0, SEEK_END) != 0 || (size = ftell(f)) < 0 || fseek(f, 0, SEEK_SET) != 0) {
        fclose(f);
        return NULL;
    }
    text = malloc((size_t)size + 1);
    if (text && fread(text, 1, (size_t)size, f) != (size_t)size) {
        free(text);
        text = NULL;
    }
    fclose(f);
    if (text)
        text[size] = '\0';
    return text;
}

int tkn_code_load(const char *path, tkn_code_t *code)
{
    parser_t p;
    int slots[TKN_CODE_COLS * TKN_CODE_MAX_COL_DEG];
    int masks[TKN_CODE_COLS];
    int row_w, col_w, shift_w, weight_w, deg_w, edge_w, layer_w;
    int j, k;
    char *text = read_file(path);

    if (!text) {
        fprintf(stderr, "%s: cannot read the code include file\n", path);
        return -1;
    }
    memset(&p, 0, sizeof(p));
    memset(code, 0, sizeof(*code));
    p.path = path;
    p.text = text;
    p.line = 1;

    /* Parse every statement */
    next(&p);
    while (!p.failed && p.tok.kind != TOK_END) {
        if (is_word(&p, "localparam"))
            parse_localparam(&p);
        else
            fail(&p, p.tok.line, "expected 'localparam'");
    }

    /* Check the sizes against this library */
    get_int(&p, "TKN_CODE_ROWS", TKN_CODE_ROWS, TKN_CODE_ROWS);
    get_int(&p, "TKN_CODE_COLS", TKN_CODE_COLS, TKN_CODE_COLS);
    get_int(&p, "TKN_CODE_INFO_COLS", TKN_CODE_INFO_COLS, TKN_CODE_INFO_COLS);
    get_int(&p, "TKN_CODE_Z", TKN_CODE_Z, TKN_CODE_Z);
    get_int(&p, "TKN_CODE_EDGES", TKN_CODE_EDGES, TKN_CODE_EDGES);
    get_int(&p, "TKN_CODE_MAX_COL_DEG", TKN_CODE_MAX_COL_DEG, TKN_CODE_MAX_COL_DEG);
    get_int(&p, "TKN_CODE_SLOTS", TKN_CODE_COLS * TKN_CODE_MAX_COL_DEG, TKN_CODE_COLS * TKN_CODE_MAX_COL_DEG);
    get_int(&p, "TKN_CODE_NO_ROW", TKN_CODE_NO_ROW, TKN_CODE_NO_ROW);
    code->max_row_deg = get_int(&p, "TKN_CODE_MAX_ROW_DEG", 1, TKN_CODE_COLS);
    code->parity_shift = get_int(&p, "TKN_CODE_PARITY_SHIFT", 0, TKN_CODE_Z - 1);

    /* Field widths wide enough for their values */
    row_w = get_int(&p, "TKN_CODE_ROW_W", 4, 16);
    col_w = get_int(&p, "TKN_CODE_COL_W", 8, 16);
    shift_w = get_int(&p, "TKN_CODE_SHIFT_W", 7, 16);
    weight_w = get_int(&p, "TKN_CODE_WEIGHT_W", 3, 16);
    deg_w = get_int(&p, "TKN_CODE_DEG_W", 6, 16);
    edge_w = get_int(&p, "TKN_CODE_EDGE_W", 10, 16);
    layer_w = get_int(&p, "TKN_CODE_LAYER_W", 4, 16);

    /* Column tables */
    get_table(&p, "TKN_CODE_COL_WEIGHT", TKN_CODE_COLS, weight_w, code->col_weight);
    get_table(&p, "TKN_CODE_COL_ROWS", TKN_CODE_COLS * TKN_CODE_MAX_COL_DEG, row_w, slots);
    for (j = 0; j < TKN_CODE_COLS; j++)
        for (k = 0; k < TKN_CODE_MAX_COL_DEG; k++)
            code->col_row[j][k] = slots[j * TKN_CODE_MAX_COL_DEG + k];
    get_table(&p, "TKN_CODE_COL_SHIFTS", TKN_CODE_COLS * TKN_CODE_MAX_COL_DEG, shift_w, slots);
    for (j = 0; j < TKN_CODE_COLS; j++)
        for (k = 0; k < TKN_CODE_MAX_COL_DEG; k++)
            code->col_shift[j][k] = slots[j * TKN_CODE_MAX_COL_DEG + k];
    get_table(&p, "TKN_CODE_COL_DELTA", TKN_CODE_COLS * TKN_CODE_MAX_COL_DEG, shift_w, slots);
    for (j = 0; j < TKN_CODE_COLS; j++)
        for (k = 0; k < TKN_CODE_MAX_COL_DEG; k++)
            code->col_delta[j][k] = slots[j * TKN_CODE_MAX_COL_DEG + k];
    get_table(&p, "TKN_CODE_COL_ROW_MASK", TKN_CODE_COLS, TKN_CODE_ROWS, masks);
    for (j = 0; j < TKN_CODE_COLS; j++)
        code->col_row_mask[j] = (uint32_t)masks[j];
    get_table(&p, "TKN_CODE_COL_LAYER_MASK", TKN_CODE_COLS, TKN_CODE_ROWS, masks);
    for (j = 0; j < TKN_CODE_COLS; j++)
        code->col_layer_mask[j] = (uint32_t)masks[j];

    /* Row tables */
    get_table(&p, "TKN_CODE_ROW_DEG", TKN_CODE_ROWS, deg_w, code->row_deg);
    get_table(&p, "TKN_CODE_ROW_START", TKN_CODE_ROWS, edge_w, code->row_start);
    get_table(&p, "TKN_CODE_ROW_EDGE_COL", TKN_CODE_EDGES, col_w, code->row_edge_col);
    get_table(&p, "TKN_CODE_ROW_EDGE_SHIFT", TKN_CODE_EDGES, shift_w, code->row_edge_shift);
    get_table(&p, "TKN_CODE_ROW_LAST_COL", TKN_CODE_ROWS, col_w, code->row_last_col);
    get_table(&p, "TKN_CODE_ROW_LAST_SHIFT", TKN_CODE_ROWS, shift_w, code->row_last_shift);
    get_table(&p, "TKN_CODE_ROW_LAYER", TKN_CODE_ROWS, layer_w, code->row_layer);

    /* Layer tables */
    get_table(&p, "TKN_CODE_LAYER_ORDER", TKN_CODE_ROWS, row_w, code->layer_order);
    get_table(&p, "TKN_CODE_LAYER_DEG", TKN_CODE_ROWS, deg_w, code->layer_deg);
    get_table(&p, "TKN_CODE_LAYER_START", TKN_CODE_ROWS, edge_w, code->layer_start);
    get_table(&p, "TKN_CODE_LAYER_EDGE_COL", TKN_CODE_EDGES, col_w, code->layer_edge_col);
    get_table(&p, "TKN_CODE_LAYER_EDGE_SHIFT", TKN_CODE_EDGES, shift_w, code->layer_edge_shift);

    /* Base matrix from the column slots */
    for (k = 0; k < TKN_CODE_ROWS; k++)
        for (j = 0; j < TKN_CODE_COLS; j++)
            code->shift[k][j] = -1;
    for (j = 0; !p.failed && j < TKN_CODE_COLS; j++) {
        for (k = 0; k < TKN_CODE_MAX_COL_DEG && k < code->col_weight[j]; k++) {
            int row = code->col_row[j][k];
            int shift = code->col_shift[j][k];

            if (row >= TKN_CODE_ROWS || shift >= TKN_CODE_Z) {
                fail(&p, 0, "column %d slot %d holds row %d shift %d", j, k, row, shift);
                break;
            }
            code->shift[row][j] = shift;
        }
    }

    free_params(&p);
    free(text);
    return p.failed ? -1 : 0;
}

/* Structure checks */

static int report(char *msg, int len, const char *fmt, ...)
{
    va_list ap;

    if (msg && len > 0) {
        va_start(ap, fmt);
        vsnprintf(msg, (size_t)len, fmt, ap);
        va_end(ap);
    }
    return -1;
}

static int mod_z(int value)
{
    return ((value % TKN_CODE_Z) + TKN_CODE_Z) % TKN_CODE_Z;
}

static int check_columns(const tkn_code_t *c, char *msg, int len)
{
    int j, k, i;
    int a = c->parity_shift;

    if (a <= 0 || a >= TKN_CODE_Z)
        return report(msg, len, "parity shift %d must be 1 to %d", a, TKN_CODE_Z - 1);

    for (j = 0; j < TKN_CODE_COLS; j++) {
        int weight = c->col_weight[j];
        int expected = j < TKN_CODE_INFO_COLS ? 4 : (j == TKN_CODE_INFO_COLS ? 3 : 2);
        uint32_t mask = 0;

        if (weight != expected)
            return report(msg, len, "column %d has weight %d, expected %d", j, weight, expected);
        for (k = 0; k < TKN_CODE_MAX_COL_DEG; k++) {
            int row = c->col_row[j][k];

            if (k >= weight) {
                if (row != TKN_CODE_NO_ROW || c->col_shift[j][k] != 0 || c->col_delta[j][k] != 0)
                    return report(msg, len, "column %d unused slot %d is not empty", j, k);
                continue;
            }
            if (row >= TKN_CODE_ROWS)
                return report(msg, len, "column %d slot %d has row %d", j, k, row);
            if (k > 0 && row <= c->col_row[j][k - 1])
                return report(msg, len, "column %d rows are not ascending", j);
            if (c->col_shift[j][k] < 0 || c->col_shift[j][k] >= TKN_CODE_Z)
                return report(msg, len, "column %d slot %d shift out of range", j, k);
            mask |= 1u << row;
        }
        if (mask != c->col_row_mask[j])
            return report(msg, len, "column %d row mask %#x, rows give %#x", j, c->col_row_mask[j], mask);
    }

    /* Dual-diagonal parity part */
    j = TKN_CODE_INFO_COLS;
    if (c->col_row[j][0] != 0 || c->col_row[j][1] != MIDDLE_ROW || c->col_row[j][2] != TKN_CODE_ROWS - 1 ||
        c->col_shift[j][0] != a || c->col_shift[j][1] != 0 || c->col_shift[j][2] != a)
        return report(msg, len, "column %d must hold shifts a, 0, a in rows 0, 7, 14", j);
    for (k = 1; k < TKN_CODE_ROWS; k++) {
        j = TKN_CODE_INFO_COLS + k;
        if (c->col_row[j][0] != k - 1 || c->col_row[j][1] != k || c->col_shift[j][0] != 0 ||
            c->col_shift[j][1] != 0)
            return report(msg, len, "column %d must hold identities in rows %d and %d", j, k - 1, k);
    }

    /* Base matrix view */
    for (i = 0; i < TKN_CODE_ROWS; i++) {
        for (j = 0; j < TKN_CODE_COLS; j++) {
            int expected = -1;

            for (k = 0; k < c->col_weight[j]; k++)
                if (c->col_row[j][k] == i)
                    expected = c->col_shift[j][k];
            if (c->shift[i][j] != expected)
                return report(msg, len, "shift[%d][%d] disagrees with the column tables", i, j);
        }
    }
    return 0;
}

static int check_rows(const tkn_code_t *c, char *msg, int len)
{
    int i, j, k;
    int edges = 0;
    int max_deg = 0;

    for (i = 0; i < TKN_CODE_ROWS; i++) {
        int deg = 0;

        for (j = 0; j < TKN_CODE_COLS; j++)
            deg += c->shift[i][j] >= 0;
        if (deg > TKN_CODE_ROW_DEG_LIMIT)
            return report(msg, len, "row %d degree %d over %d", i, deg, TKN_CODE_ROW_DEG_LIMIT);
        if (deg > max_deg)
            max_deg = deg;
        if (c->row_deg[i] != deg)
            return report(msg, len, "row %d degree table %d, matrix %d", i, c->row_deg[i], deg);
        if (c->row_start[i] != edges)
            return report(msg, len, "row %d starts at edge %d, expected %d", i, c->row_start[i], edges);
        edges += deg;
    }
    if (edges != TKN_CODE_EDGES)
        return report(msg, len, "%d circulants, expected %d", edges, TKN_CODE_EDGES);
    if (c->max_row_deg != max_deg)
        return report(msg, len, "maximum row degree %d, matrix %d", c->max_row_deg, max_deg);

    /* Row edge lists, columns ascending */
    for (i = 0; i < TKN_CODE_ROWS; i++) {
        int e = c->row_start[i];
        int last = -1;

        for (j = 0; j < TKN_CODE_COLS; j++) {
            if (c->shift[i][j] < 0)
                continue;
            if (c->row_edge_col[e] != j || c->row_edge_shift[e] != c->shift[i][j])
                return report(msg, len, "row %d edge %d should be column %d shift %d", i, e, j, c->shift[i][j]);
            e++;
            last = j;
        }
        if (c->row_last_col[i] != last || c->row_last_shift[i] != c->shift[i][last])
            return report(msg, len, "row %d last column should be %d", i, last);
    }

    /* Syndrome alignment rotations */
    for (j = 0; j < TKN_CODE_COLS; j++) {
        for (k = 0; k < c->col_weight[j]; k++) {
            int row = c->col_row[j][k];
            int prev = -1;
            int col;

            for (col = j - 1; col >= 0 && prev < 0; col--)
                if (c->shift[row][col] >= 0)
                    prev = col;
            if (prev < 0)
                prev = c->row_last_col[row];
            if (c->col_delta[j][k] != mod_z(c->shift[row][j] - c->shift[row][prev]))
                return report(msg, len, "column %d row %d rotation %d, expected %d", j, row, c->col_delta[j][k],
                              mod_z(c->shift[row][j] - c->shift[row][prev]));
        }
    }
    return 0;
}

static int check_cycles(const tkn_code_t *c, char *msg, int len)
{
    int r1, r2, c1, c2;

    for (r1 = 0; r1 < TKN_CODE_ROWS; r1++) {
        for (r2 = r1 + 1; r2 < TKN_CODE_ROWS; r2++) {
            int seen[TKN_CODE_Z];

            for (c1 = 0; c1 < TKN_CODE_Z; c1++)
                seen[c1] = -1;
            for (c2 = 0; c2 < TKN_CODE_COLS; c2++) {
                int d;

                if (c->shift[r1][c2] < 0 || c->shift[r2][c2] < 0)
                    continue;
                d = mod_z(c->shift[r1][c2] - c->shift[r2][c2]);
                if (seen[d] >= 0)
                    return report(msg, len, "4-cycle on rows %d, %d and columns %d, %d", r1, r2, seen[d], c2);
                seen[d] = c2;
            }
        }
    }
    return 0;
}

static int in_row(const tkn_code_t *c, int row, int col)
{
    return c->shift[row][col] >= 0;
}

static int check_layers(const tkn_code_t *c, char *msg, int len)
{
    int p, k, j;
    int edges = 0;
    uint32_t masks[TKN_CODE_COLS];
    int seen_row[TKN_CODE_ROWS];

    memset(masks, 0, sizeof(masks));
    memset(seen_row, 0, sizeof(seen_row));
    for (p = 0; p < TKN_CODE_ROWS; p++) {
        int row = c->layer_order[p];

        if (row < 0 || row >= TKN_CODE_ROWS || seen_row[row])
            return report(msg, len, "layer order is not a permutation of the rows");
        seen_row[row] = 1;
        if (c->row_layer[row] != p)
            return report(msg, len, "row %d layer position %d, order gives %d", row, c->row_layer[row], p);
        if (c->layer_deg[p] != c->row_deg[row])
            return report(msg, len, "layer %d degree %d, row %d has %d", p, c->layer_deg[p], row, c->row_deg[row]);
        if (c->layer_start[p] != edges)
            return report(msg, len, "layer %d starts at edge %d, expected %d", p, c->layer_start[p], edges);
        edges += c->layer_deg[p];
    }

    for (p = 0; p < TKN_CODE_ROWS; p++) {
        int row = c->layer_order[p];
        int ahead = c->layer_order[(p + 1) % TKN_CODE_ROWS];
        int behind = c->layer_order[(p + TKN_CODE_ROWS - 1) % TKN_CODE_ROWS];
        int start = c->layer_start[p];
        int deg = c->layer_deg[p];
        int used[TKN_CODE_COLS];

        /* Layer edges are the row's circulants once each */
        memset(used, 0, sizeof(used));
        for (k = 0; k < deg; k++) {
            int col = c->layer_edge_col[start + k];

            if (col >= TKN_CODE_COLS || !in_row(c, row, col) || used[col])
                return report(msg, len, "layer %d edge %d column %d is not a new circulant of row %d", p, k, col, row);
            if (c->layer_edge_shift[start + k] != c->shift[row][col])
                return report(msg, len, "layer %d edge %d has the wrong shift", p, k);
            used[col] = 1;
            masks[col] |= 1u << p;
        }

        /* Columns for the next layer first, columns from the last layer last */
        for (k = 0; k + 1 < deg; k++) {
            int here = c->layer_edge_col[start + k];
            int there = c->layer_edge_col[start + k + 1];
            int here_next = in_row(c, ahead, here) && !in_row(c, behind, here);
            int there_next = in_row(c, ahead, there) && !in_row(c, behind, there);
            int here_prev = in_row(c, behind, here) && !in_row(c, ahead, here);
            int there_prev = in_row(c, behind, there) && !in_row(c, ahead, there);

            if ((there_next && !here_next) || (here_prev && !there_prev))
                return report(msg, len, "layer %d orders columns %d and %d against the hazard rule", p, here, there);
        }
    }

    for (j = 0; j < TKN_CODE_COLS; j++)
        if (masks[j] != c->col_layer_mask[j])
            return report(msg, len, "column %d layer mask %#x, layers give %#x", j, c->col_layer_mask[j], masks[j]);
    return 0;
}

int tkn_code_check(const tkn_code_t *code, char *msg, int len)
{
    if (msg && len > 0)
        msg[0] = '\0';
    if (check_columns(code, msg, len) || check_cycles(code, msg, len) || check_rows(code, msg, len) ||
        check_layers(code, msg, len))
        return -1;
    return 0;
}

/* Girth by breadth-first search of the expanded graph from one variable of
 * every column block. The cyclic shift of all blocks is an automorphism, so
 * these sources meet every cycle. */
int tkn_code_girth(const tkn_code_t *code)
{
    enum { NODES = TKN_CODE_N + TKN_CODE_M };
    int *first = calloc(NODES + 1, sizeof(int));
    int *adjacent = malloc(2 * (size_t)TKN_CODE_EDGES * TKN_CODE_Z * sizeof(int));
    int *fill = calloc(NODES, sizeof(int));
    int *dist = malloc(NODES * sizeof(int));
    int *parent = malloc(NODES * sizeof(int));
    int *queue = malloc(NODES * sizeof(int));
    int girth = 0;
    int j, k, r, n;

    if (!first || !adjacent || !fill || !dist || !parent || !queue) {
        girth = -1;
        goto done;
    }

    /* Refuse slots that would index past the graph */
    for (j = 0; j < TKN_CODE_COLS; j++) {
        if (code->col_weight[j] < 0 || code->col_weight[j] > TKN_CODE_MAX_COL_DEG)
            girth = -1;
        for (k = 0; k < code->col_weight[j] && girth == 0; k++)
            if (code->col_row[j][k] < 0 || code->col_row[j][k] >= TKN_CODE_ROWS || code->col_shift[j][k] < 0)
                girth = -1;
    }
    if (girth < 0)
        goto done;

    /* Adjacency lists from the column slots */
    for (j = 0; j < TKN_CODE_COLS; j++) {
        for (k = 0; k < code->col_weight[j]; k++) {
            int row = code->col_row[j][k];

            for (r = 0; r < TKN_CODE_Z; r++) {
                first[j * TKN_CODE_Z + r + 1]++;
                first[TKN_CODE_N + row * TKN_CODE_Z + r + 1]++;
            }
        }
    }
    for (n = 0; n < NODES; n++)
        first[n + 1] += first[n];
    for (j = 0; j < TKN_CODE_COLS; j++) {
        for (k = 0; k < code->col_weight[j]; k++) {
            int row = code->col_row[j][k];
            int shift = code->col_shift[j][k];

            for (r = 0; r < TKN_CODE_Z; r++) {
                int check = TKN_CODE_N + row * TKN_CODE_Z + r;
                int bit = j * TKN_CODE_Z + (r + shift) % TKN_CODE_Z;

                adjacent[first[check] + fill[check]++] = bit;
                adjacent[first[bit] + fill[bit]++] = check;
            }
        }
    }

    for (j = 0; j < TKN_CODE_COLS; j++) {
        int head = 0;
        int tail = 0;
        int source = j * TKN_CODE_Z;

        for (n = 0; n < NODES; n++)
            dist[n] = -1;
        dist[source] = 0;
        parent[source] = -1;
        queue[tail++] = source;
        while (head < tail) {
            int u = queue[head++];
            int e;

            if (girth && 2 * dist[u] >= girth)
                break;
            for (e = first[u]; e < first[u + 1]; e++) {
                int w = adjacent[e];

                if (w == parent[u])
                    continue;
                if (dist[w] < 0) {
                    dist[w] = dist[u] + 1;
                    parent[w] = u;
                    queue[tail++] = w;
                } else if (!girth || dist[u] + dist[w] + 1 < girth) {
                    girth = dist[u] + dist[w] + 1;
                }
            }
        }
    }

done:
    free(first);
    free(adjacent);
    free(fill);
    free(dist);
    free(parent);
    free(queue);
    return girth;
}

void tkn_code_syndrome(const tkn_code_t *code, const uint8_t *bits, uint8_t *syndrome)
{
    int i, e, r;

    for (i = 0; i < TKN_CODE_ROWS; i++) {
        uint8_t *row = syndrome + i * TKN_CODE_Z;

        memset(row, 0, TKN_CODE_Z);
        for (e = code->row_start[i]; e < code->row_start[i] + code->row_deg[i]; e++) {
            const uint8_t *block = bits + code->row_edge_col[e] * TKN_CODE_Z;
            int shift = code->row_edge_shift[e];

            for (r = 0; r < TKN_CODE_Z; r++)
                row[r] ^= block[(r + shift) % TKN_CODE_Z] & 1;
        }
    }
}

void tkn_code_encode(const tkn_code_t *code, const uint8_t *info, uint8_t *codeword)
{
    uint8_t lambda[TKN_CODE_ROWS][TKN_CODE_Z];
    uint8_t *parity = codeword + TKN_CODE_K;
    int a = code->parity_shift;
    int i, e, r, t;

    for (i = 0; i < TKN_CODE_K; i++)
        codeword[i] = info[i] & 1;

    /* Row sums of the information part */
    for (i = 0; i < TKN_CODE_ROWS; i++) {
        memset(lambda[i], 0, TKN_CODE_Z);
        for (e = code->row_start[i]; e < code->row_start[i] + code->row_deg[i]; e++) {
            const uint8_t *block = codeword + code->row_edge_col[e] * TKN_CODE_Z;
            int shift = code->row_edge_shift[e];

            if (code->row_edge_col[e] >= TKN_CODE_INFO_COLS)
                continue;
            for (r = 0; r < TKN_CODE_Z; r++)
                lambda[i][r] ^= block[(r + shift) % TKN_CODE_Z];
        }
    }

    /* First parity block is the sum of all rows */
    for (r = 0; r < TKN_CODE_Z; r++) {
        uint8_t sum = 0;

        for (i = 0; i < TKN_CODE_ROWS; i++)
            sum ^= lambda[i][r];
        parity[r] = sum;
    }

    /* Staircase recursion, with the first block again in the middle row */
    for (r = 0; r < TKN_CODE_Z; r++)
        parity[TKN_CODE_Z + r] = lambda[0][r] ^ parity[(r + a) % TKN_CODE_Z];
    for (t = 1; t < TKN_CODE_ROWS - 1; t++) {
        uint8_t *block = parity + t * TKN_CODE_Z;

        for (r = 0; r < TKN_CODE_Z; r++)
            block[TKN_CODE_Z + r] = lambda[t][r] ^ block[r] ^ (t == MIDDLE_ROW ? parity[r] : 0);
    }
}
