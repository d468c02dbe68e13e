/* Takin-ECC recovery-policy model */

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "tkn_model_int.h"
#include "tkn_model_rec.h"
#include "tkn_regs.h"

/*
 * Each page under policy auto or a soft policy is followed from its first
 * request to the response of its last read. The ladder's choices are those of
 * the specification, one outcome each. Only timing is left open: the cycle in
 * which a setting, a tracking sweep or a table change is seen by a request. A
 * page keeps every state that those windows allow, and each request of the
 * design keeps only the states that could have issued it. A retry-table
 * commit is taken between two table operations, at most the specification's
 * bound after its write, so a retry scan reads one table generation: any
 * generation taken by the time its request is offered and not before the
 * event that started it. A repeat after a FAIL sends the set of the read it
 * repeats.
 *
 * Every read keeps its offset code and its full set, the seven offsets that
 * its table operation read. A later step that uses the set of an earlier
 * read (a tried set, the valley base or a soft centre) takes that full set
 * and applies its own levels, so no commit or learned-set write after the
 * read changes it.
 */

#define REC_MAX_STATES  64
#define REC_MAX_ALTS    1024
#define REC_MAX_VALUES  32
#define REC_MAX_TRIED   40
#define REC_LEVELS      7
#define REC_CWS         8
#define REC_CODE_LEARNED 16
#define REC_CODE_DEFAULT 17
#define REC_CODE_NONE   0xFF
#define REC_CODE_PROBE  REC_CODE_LEARNED
#define REC_LARGE       0x7FFFFFFF
#define REC_COMMITS     64

/* Cycles around a commit's take in which its tracking sweep or drop is left open */
#define REC_TAKE_SLACK  2

/* Cycles in which an earlier table value or a running sweep may still be seen */
#define REC_TABLE_WINDOW 32
/* Cycles either side of a response in which the testbench may see a register write out of order */
#define REC_LATCH_SLACK 2
#define REC_SWEEP_WINDOW 4096

enum { S_FIRST, S_REPEAT, S_TRACK, S_RETRY, S_VALLEY, S_PROBE, S_FINAL, S_RREPEAT,
       S_SOFT_START, S_SOFT, S_END, S_DONE, S_WAIT };
enum { K_FIRST, K_REPEAT1, K_TRACK, K_RETRY, K_PROBE, K_FINAL, K_SOFT };
enum { CW_OFF, CW_FIRST, CW_FAILING, CW_FINAL };

typedef struct {
    int status;
    int flags;
    int decoder;
    int corr;
    int iters;
    int reads;
    int code;
    int written;
    int soft_ok;
    uint64_t offsets;
} rec_record_t;

typedef struct {
    int phase;
    int reads;
    int hard;
    int soft;
    int first_reads;
    int read_fail;
    int crc_seen;
    int last_decoder;
    int last_iters;
    int got;
    int soft_done;
    int decode_due;
    rec_record_t rec;
} rec_cw_t;

typedef struct {
    uint64_t offsets;
    uint64_t full;
    /* Offset codes the read may have had, one bit per code, when scans of several tables chose the same set */
    uint32_t codes;
    int probe;
    long long scan_lo;
    long long scan_hi;
    int have[REC_CWS];
    int weight[REC_CWS];
    int ones[REC_CWS];
} rec_tried_t;

typedef struct {
    int step;
    rec_cw_t cw[REC_CWS];

    /* Settings latched when the step started, and the earliest cycle it may have started */
    uint32_t split;
    uint32_t levels;
    uint32_t delta;
    int latch_for;
    long long event_at;

    /* Open read */
    int kind;
    int tag;
    int mask;
    int sense;
    int code;
    int repeat;
    int rep_mask;
    uint64_t offsets;
    int cur_tried;
    long long req_at;
    long long req_since;
    long long centre_at;
    long long copy_at;
    long long scan_lo;
    long long centre_scan_lo;
    long long centre_scan_hi;

    /* Tried sets */
    int ntried;
    rec_tried_t tried[REC_MAX_TRIED];

    /* Retry walk, and the table generation of the scan being made */
    int retry_next;
    int gen_now;

    /* Valley search */
    int valley_ran;
    int pilot;
    int nlev;
    int levels_of_page[REC_LEVELS];
    int lev_i;
    int probes;
    int step_size;
    uint64_t base;
    uint64_t work;
    uint64_t base_full;
    uint64_t work_full;
    int base_tried;
    int probe_m;
    int probe_done;
    int probe_have[5];
    int probe_ones[5];
    int probes_issued;
    int probes_cut;
    int learned_pending;

    /* Soft sequence */
    int soft_cw;
    int soft_pos;
    int centre_code;
    uint64_t centre;
} rec_state_t;

typedef struct {
    int die;
    int row;
    int ptype;
    int mask;
    int policy;
    int lut;
    int pairs;
    int desync;
    int overflow;
    int in_recovery;
    int failing_seen;
    int published;
    int released;
    rec_record_t final[REC_CWS];
    int track_pending[REC_CWS];
    uint64_t rlt_open;
    uint64_t rlt_hist_open;
    long long track_begun[REC_CWS];
    int nstates;
    rec_state_t states[REC_MAX_STATES];
} rec_page_t;

typedef struct {
    int end;
    int sense;
    int mask;
    uint64_t offsets;
    rec_state_t st;
} rec_alt_t;

#define REC_VER_HISTORY 16

typedef struct {
    uint64_t cur;
    uint64_t prev;
    long long at;
    /* Earlier values, each with the cycle in which it was replaced */
    uint64_t old[REC_VER_HISTORY];
    long long old_until[REC_VER_HISTORY];
    int nold;
} rec_ver_t;

/* Tracking-cache possibilities: young code c in bit c, old code c in bit 18 + c */
#define RLT_ENTRIES    1024
#define RLT_GROUPS     128
#define RLT_CODES      18
#define RLT_YOUNG(c)   (1ull << (c))
#define RLT_OLD(c)     (1ull << (RLT_CODES + (c)))
#define RLT_INVALID    (1ull << (2 * RLT_CODES))
#define RLT_YOUNG_ALL  ((1ull << RLT_CODES) - 1)
#define RLT_RETRY_ALL  ((1ull << 16) - 1)

static struct {
    int has_soft;
    int has_rlt;
    long long now;
    long long since;
    rec_page_t **pages;
    int capacity;
    rec_ver_t retry[16];
    rec_ver_t split;
    rec_ver_t page_levels;
    rec_ver_t soft_delta;
    rec_ver_t learned[8];
    rec_ver_t learned_full[8];
    uint64_t rlt[RLT_ENTRIES];
    uint64_t rlt_hist[RLT_ENTRIES];
    int rlt_pending[RLT_ENTRIES];
    uint64_t rlt_before[RLT_ENTRIES];
    int rlt_met[RLT_ENTRIES];
    long long rlt_sweep_at[RLT_ENTRIES];
    long long sweep_at;
    long long commit_at;
    long long flush_at[8];
    int age_period;
    long long age_since;

    /*
     * Retry tables by generation, one per commit taken, with the cycles in
     * which the take may have happened, and the tracking entries as they were
     * before the latest commit's sweep
     */
    int stamped;
    long long stamp;
    long long gens;
    long long take_lo[REC_COMMITS];
    long long take_hi[REC_COMMITS];
    int take_known[REC_COMMITS];
    uint64_t tables[REC_COMMITS][16];
    uint64_t rlt_pre[RLT_ENTRIES];
    char msg[4096];
} rec;

static rec_alt_t alt_buf[REC_MAX_ALTS];
/* Set when a page needs more states or reads than the model keeps, which fails the check */
static int state_overflow;
static long long take_latest(void);
static int alt_count;

static void rec_msg(const char *fmt, ...)
{
    va_list args;
    size_t used = strlen(rec.msg);

    if (used >= sizeof rec.msg - 2)
        return;
    va_start(args, fmt);
    vsnprintf(rec.msg + used, sizeof rec.msg - used, fmt, args);
    va_end(args);
}

const char *tkn_rec_message(void)
{
    return rec.msg;
}


/* Registers from the model's mirror */
static uint32_t reg(uint32_t addr)
{
    return (uint32_t)tkn_model_get_reg((int)addr);
}

static int level_mask(uint32_t page_levels, int ptype)
{
    return (int)((page_levels >> (8 * (ptype & 3))) & 0x7Fu);
}

static int off_get(uint64_t offsets, int level)
{
    return (int)(int8_t)(uint8_t)(offsets >> (8 * level));
}

static uint64_t off_set(uint64_t offsets, int level, int value)
{
    offsets &= ~(0xFFull << (8 * level));
    return offsets | ((uint64_t)(uint8_t)value << (8 * level));
}

static int sat8(int value)
{
    return value < -128 ? -128 : value > 127 ? 127 : value;
}

static uint64_t off_mask(uint64_t offsets, uint32_t page_levels, int ptype)
{
    int levels = level_mask(page_levels, ptype);

    for (int l = 0; l < REC_LEVELS; l++)
        if (!((levels >> l) & 1))
            offsets = off_set(offsets, l, 0);
    return offsets & 0x00FFFFFFFFFFFFFFull;
}

static uint64_t retry_active(int entry)
{
    uint64_t lo = reg(TKN_RETRY_ACT_LO(entry));
    uint64_t hi = reg(TKN_RETRY_ACT_HI(entry)) & 0xFFFFFFu;

    return lo | (hi << 32);
}

/* Values a versioned table entry may have for a request valid since rec.since */
static int ver_values(const rec_ver_t *ver, long long from, uint64_t *out)
{
    int n = 1;

    out[0] = ver->cur;
    if (from > rec.since)
        from = rec.since;
    for (int i = 0; i < ver->nold && n < REC_MAX_VALUES / 2; i++) {
        int dup = 0;
        if (ver->old_until[i] < from - REC_TABLE_WINDOW)
            break;
        for (int j = 0; j < n; j++)
            dup |= out[j] == ver->old[i];
        if (!dup)
            out[n++] = ver->old[i];
    }
    return n;
}

static int entry_values(int entry, long long from, long long to, uint64_t *out, long long *gens);

/* Values of an offset code expanded by an operation between the cycles from and rec.since */
static int code_values(int die, int code, long long from, uint64_t *out)
{
    if (code == REC_CODE_DEFAULT) {
        out[0] = 0;
        return 1;
    }
    if (code == REC_CODE_LEARNED) {
        /*
         * The learned set may keep the base's offsets of levels the page does
         * not use, and the expansion may be made at any time since from
         */
        uint64_t more[REC_MAX_VALUES];
        int n = ver_values(&rec.learned[die & 7], from, out);
        int m = ver_values(&rec.learned_full[die & 7], from, more);
        for (int i = 0; i < m && n < REC_MAX_VALUES; i++) {
            int dup = 0;
            for (int j = 0; j < n; j++)
                dup |= out[j] == more[i];
            if (!dup)
                out[n++] = more[i];
        }
        return n;
    }
    return entry_values(code & 15, from, rec.since, out, NULL);
}

static void ver_write(rec_ver_t *ver, uint64_t value)
{
    if (ver->cur == value)
        return;
    memmove(&ver->old[1], &ver->old[0], sizeof ver->old[0] * (REC_VER_HISTORY - 1));
    memmove(&ver->old_until[1], &ver->old_until[0], sizeof ver->old_until[0] * (REC_VER_HISTORY - 1));
    ver->old[0] = ver->cur;
    ver->old_until[0] = rec.now;
    if (ver->nold < REC_VER_HISTORY)
        ver->nold++;
    ver->prev = ver->cur;
    ver->cur = value;
    ver->at = rec.now;
}

/* Retry-table commits */
void tkn_rec_stamp(long long stamp)
{
    rec.stamp = stamp;
    rec.stamped = 1;
}

/* Retry table of one generation */
static uint64_t table_entry(long long gen, int entry)
{
    return rec.tables[gen % REC_COMMITS][entry & 15] & 0x00FFFFFFFFFFFFFFull;
}

/*
 * Generations a table operation may have read when it ran between the cycles
 * from and to: every commit surely taken before from, up to every commit that
 * may have been taken by to
 */
static void gen_range(long long from, long long to, long long *lo, long long *hi)
{
    long long n = rec.gens;
    long long oldest = rec.gens - REC_COMMITS + 2;

    if (oldest < 0)
        oldest = 0;
    *hi = n;
    while (*hi > oldest && rec.take_lo[*hi % REC_COMMITS] > to)
        (*hi)--;
    *lo = *hi;
    while (*lo > oldest && rec.take_hi[*lo % REC_COMMITS] + REC_TAKE_SLACK >= from)
        (*lo)--;
}

/* Distinct values of a retry entry over the generations an operation may read */
static int entry_values(int entry, long long from, long long to, uint64_t *out, long long *gens)
{
    long long lo;
    long long hi;
    int n = 0;

    gen_range(from, to, &lo, &hi);
    for (long long g = hi; g >= lo && n < REC_MAX_VALUES; g--) {
        uint64_t value = table_entry(g, entry);
        int dup = 0;
        for (int i = 0; i < n; i++)
            dup |= out[i] == value;
        if (!dup) {
            if (gens)
                gens[n] = g;
            out[n++] = value;
        }
    }
    return n;
}

/* Note changes of the settings that a step or a soft sequence latches */
static void settings_poll(void)
{
    ver_write(&rec.split, reg(TKN_RR_SPLIT));
    ver_write(&rec.page_levels, reg(TKN_PAGE_LEVELS));
    ver_write(&rec.soft_delta, reg(TKN_SOFT_DELTA));
}

/*
 * Values a setting had at some cycle from one cycle to another. A tracking,
 * retry or valley step uses the values of the cycle of the page's latest
 * response, while a soft sequence may latch long after, since it waits for
 * the sequences of other pages.
 */
static int setting_values(const rec_ver_t *ver, long long from, long long to, uint32_t *out)
{
    int n = 0;

    if (ver->at <= to || ver->nold == 0)
        out[n++] = (uint32_t)ver->cur;
    for (int i = 0; i < ver->nold; i++) {
        long long start = i + 1 < ver->nold ? ver->old_until[i + 1] : -(1ll << 40);
        int dup = 0;
        if (ver->old_until[i] < from)
            break;
        if (start > to)
            continue;
        for (int j = 0; j < n; j++)
            dup |= out[j] == (uint32_t)ver->old[i];
        if (!dup)
            out[n++] = (uint32_t)ver->old[i];
    }
    if (n == 0)
        out[n++] = (uint32_t)ver->cur;
    return n;
}

/* Tracking cache */
static int rlt_index(int die, int row)
{
    int shift = (int)(reg(TKN_RLT_CFG) & TKN_RLT_CFG_SHIFT_MASK);
    int group = (int)(((uint32_t)row >> shift) % RLT_GROUPS);

    return (die & 7) * RLT_GROUPS + group;
}

static uint64_t rlt_age_of(uint64_t p)
{
    uint64_t young = p & RLT_YOUNG_ALL;
    uint64_t old = (p >> RLT_CODES) & RLT_YOUNG_ALL;
    uint64_t out = p & RLT_INVALID;

    out |= young << RLT_CODES;
    if (old)
        out |= RLT_INVALID;
    return out;
}

static uint64_t rlt_commit_of(uint64_t p)
{
    uint64_t keep = ~(RLT_RETRY_ALL | (RLT_RETRY_ALL << RLT_CODES));
    uint64_t out = p & keep;

    if (p & ~keep)
        out |= RLT_INVALID;
    return out;
}

/* Apply a sweep to one entry, or keep both outcomes where its timing is open */
static void rlt_sweep(int index, uint64_t (*op)(uint64_t), int maybe)
{
    uint64_t before = rec.rlt[index];
    uint64_t after = op ? op(before) : RLT_INVALID;

    if (maybe || rec.rlt_pending[index] > 0 || rec.now - rec.sweep_at < REC_SWEEP_WINDOW)
        rec.rlt[index] = before | after;
    else
        rec.rlt[index] = after;
    rec.rlt_sweep_at[index] = rec.now;
    rec.rlt_hist[index] |= rec.rlt[index];
}

/*
 * An update is dropped when a flush of its die came after its winning read
 * was sent (flush_lo to flush_hi), or, for a code that names a retry entry,
 * when a commit took effect after the table operation that gave the read its
 * offsets (scan_lo to scan_hi). Near either the outcome is kept open. Returns
 * 0 when no update is pending afterwards.
 */
static int rlt_update_begin(int die, int row, int code, long long flush_lo, long long flush_hi,
                            long long scan_lo, long long scan_hi)
{
    int index = rlt_index(die, row);
    long long flush = rec.flush_at[die & 7];
    int sure = 0;
    int maybe = 0;

    if (!rec.has_rlt)
        return 0;
    if (flush > flush_hi + REC_TABLE_WINDOW)
        sure = 1;
    else if (flush >= flush_lo - REC_TABLE_WINDOW)
        maybe = 1;
    if (code >= 0 && code < 16 && rec.gens > 0) {
        long long lo = rec.take_lo[rec.gens % REC_COMMITS];
        long long hi = rec.take_hi[rec.gens % REC_COMMITS];
        if (lo > scan_hi + REC_TAKE_SLACK)
            sure = 1;
        else if (hi + REC_TAKE_SLACK >= scan_lo)
            maybe = 1;
    }
    if (sure)
        return 0;
    if (rec.rlt_pending[index] == 0)
        rec.rlt_before[index] = rec.rlt[index];
    rec.rlt[index] |= RLT_YOUNG(code);
    rec.rlt_hist[index] |= rec.rlt[index];
    if (maybe)
        return 0;
    rec.rlt_pending[index]++;
    return 1;
}

static void rlt_update_end(int die, int row, int code, long long begun)
{
    int index = rlt_index(die, row);

    if (!rec.has_rlt)
        return;
    if (rec.rlt_pending[index] > 0)
        rec.rlt_pending[index]--;
    if (rec.rlt_pending[index] == 0 && rec.rlt_sweep_at[index] < begun - REC_SWEEP_WINDOW &&
        rec.sweep_at < begun - REC_SWEEP_WINDOW &&
        rec.age_period == 0)
        rec.rlt[index] = RLT_YOUNG(code);
}

/* Possible lookup results: codes 0..17, RLT_CODES for a miss */
static int rlt_lookup_more(int die, int row, uint64_t more, int *out)
{
    int index = rlt_index(die, row);
    uint64_t p = (rec.rlt_met[index] ? rec.rlt_before[index] : rec.rlt[index]) | more;
    int n = 0;

    /* Before the latest commit is taken its sweep has not started */
    if (rec.gens > 0 && rec.since >= rec.commit_at && rec.since <= take_latest() + REC_TAKE_SLACK)
        p |= rec.rlt_pre[index];

    if (rec.age_period > 0)
        p |= rlt_age_of(p) | rlt_age_of(rlt_age_of(p));
    /* A sweep makes lookups of its own entries miss; a flush only holds off other dies */
    if (rec.since - rec.rlt_sweep_at[index] < REC_SWEEP_WINDOW)
        p |= RLT_INVALID;
    for (int c = 0; c < RLT_CODES; c++)
        if (p & (RLT_YOUNG(c) | RLT_OLD(c)))
            out[n++] = c;
    if ((p & RLT_INVALID) || n == 0)
        out[n++] = RLT_CODES;
    return n;
}

static int rlt_lookup(int die, int row, int *out)
{
    return rlt_lookup_more(die, row, 0, out);
}

static uint64_t rlt_now(int die, int row)
{
    return rec.rlt[rlt_index(die, row)];
}

void tkn_rec_rlt_flush(int die)
{
    int maybe = rec.now - rec.sweep_at < REC_SWEEP_WINDOW;

    rec.flush_at[die & 7] = rec.now;
    for (int g = 0; g < RLT_GROUPS; g++)
        rlt_sweep((die & 7) * RLT_GROUPS + g, NULL, maybe);
    rec.sweep_at = rec.now;
}

void tkn_rec_rlt_age(void)
{
    int maybe = rec.now - rec.sweep_at < REC_SWEEP_WINDOW;

    for (int i = 0; i < RLT_ENTRIES; i++)
        rlt_sweep(i, rlt_age_of, maybe);
    rec.sweep_at = rec.now;
}

void tkn_rec_rlt_period(int period)
{
    /* Ticks of the old period may have aged any entry */
    if (rec.age_period > 0)
        for (int i = 0; i < RLT_ENTRIES; i++)
            rec.rlt[i] |= rlt_age_of(rec.rlt[i]) | rlt_age_of(rlt_age_of(rec.rlt[i])) | RLT_INVALID;
    rec.age_period = period;
    rec.age_since = rec.now;
}

/*
 * A retry-table commit was written. It is pending until the sequencer takes
 * it, at most the bound after the write. A second write while the first is
 * pending merges with it: the shadow cannot change while a commit is pending,
 * so a write with the same content as a commit that may still be pending is
 * taken as merged, and one with new content shows that the commit before was
 * taken.
 */
void tkn_rec_retry_commit(void)
{
    long long n = rec.gens;
    uint64_t table[16];
    int same = 1;
    int maybe = rec.now - rec.sweep_at < REC_SWEEP_WINDOW;

    rec.commit_at = rec.now;
    for (int e = 0; e < 16; e++) {
        table[e] = retry_active(e);
        same &= (table[e] & 0x00FFFFFFFFFFFFFFull) == table_entry(n, e);
    }
    if (n > 0 && !rec.take_known[n % REC_COMMITS] && rec.take_hi[n % REC_COMMITS] >= rec.now) {
        if (same)
            return;
        rec.take_hi[n % REC_COMMITS] = rec.now;
    }
    n = ++rec.gens;
    rec.take_lo[n % REC_COMMITS] = rec.now;
    rec.take_hi[n % REC_COMMITS] = rec.now + TKN_REC_COMMIT_BOUND + REC_TAKE_SLACK;
    rec.take_known[n % REC_COMMITS] = 0;
    for (int e = 0; e < 16; e++) {
        rec.tables[n % REC_COMMITS][e] = table[e];
        ver_write(&rec.retry[e], table[e]);
    }

    /* The sweep starts at the take, so a lookup before it may still find the old entry */
    memcpy(rec.rlt_pre, rec.rlt, sizeof rec.rlt_pre);
    for (int i = 0; i < RLT_ENTRIES; i++)
        rlt_sweep(i, rlt_commit_of, maybe);
    rec.sweep_at = rec.now;
}

/* The testbench saw the latest commit taken between the cycles lo and hi */
void tkn_rec_retry_taken(long long lo, long long hi)
{
    long long n = rec.gens % REC_COMMITS;

    if (rec.gens == 0)
        return;
    if (lo > rec.take_lo[n])
        rec.take_lo[n] = lo;
    if (hi < rec.take_hi[n])
        rec.take_hi[n] = hi;
    if (rec.take_lo[n] > rec.take_hi[n])
        rec_msg("commit reported taken outside its window; ");
    rec.take_known[n] = 1;
}

int tkn_rec_commit_bound(void)
{
    return TKN_REC_COMMIT_BOUND;
}

/* Latest cycle in which the latest commit may have been taken */
static long long take_latest(void)
{
    return rec.gens > 0 ? rec.take_hi[rec.gens % REC_COMMITS] : -(1ll << 40);
}

/* A lookup was taken in the same cycle as the pending update of its entry */
void tkn_rec_rlt_met(int die, int row)
{
    int index = rlt_index(die, row);

    if (rec.rlt_pending[index] > 0)
        rec.rlt_met[index] = 1;
}

int tkn_rec_rlt_state(int die, int row)
{
    uint64_t p = rec.rlt[rlt_index(die, row)];
    int code = -1;

    for (int c = 0; c < RLT_CODES; c++) {
        if (p & (RLT_YOUNG(c) | RLT_OLD(c))) {
            if (code >= 0)
                return -2;
            code = c;
        }
    }
    if (p & RLT_INVALID)
        return code >= 0 ? -2 : -1;
    return code;
}

long long tkn_rec_learned(int die)
{
    return (long long)rec.learned[die & 7].cur;
}

long long tkn_rec_learned_full(int die)
{
    return (long long)rec.learned_full[die & 7].cur;
}

int tkn_rec_learned_sure(int die)
{
    const rec_ver_t *ver = &rec.learned[die & 7];

    return ver->cur == ver->prev || ver->at < rec.now - REC_TABLE_WINDOW;
}

/* Pages */
static rec_page_t *page_of(int job)
{
    if (job < 0 || job >= rec.capacity)
        return NULL;
    return rec.pages[job];
}

static void page_free(int job)
{
    if (job >= 0 && job < rec.capacity) {
        free(rec.pages[job]);
        rec.pages[job] = NULL;
    }
}

void tkn_rec_reset(int has_soft, int has_rlt)
{
    for (int j = 0; j < rec.capacity; j++)
        free(rec.pages[j]);
    free(rec.pages);
    memset(&rec, 0, sizeof rec);
    rec.has_soft = has_soft;
    rec.has_rlt = has_rlt;
    rec.sweep_at = -(1ll << 40);
    rec.commit_at = -(1ll << 40);
    for (int d = 0; d < 8; d++)
        rec.flush_at[d] = -(1ll << 40);
    rec.age_since = 0;
    for (int e = 0; e < 16; e++) {
        rec.retry[e].cur = retry_active(e);
        rec.retry[e].prev = rec.retry[e].cur;
        rec.retry[e].at = -(1ll << 40);
        rec.tables[0][e] = rec.retry[e].cur;
    }
    rec.take_lo[0] = -(1ll << 40);
    rec.take_hi[0] = -(1ll << 40);
    rec.take_known[0] = 1;
    for (int d = 0; d < 8; d++) {
        rec.learned[d].at = -(1ll << 40);
        rec.learned_full[d].at = -(1ll << 40);
    }
    settings_poll();
    rec.split.prev = rec.split.cur;
    rec.page_levels.prev = rec.page_levels.cur;
    rec.soft_delta.prev = rec.soft_delta.cur;
    rec.split.at = rec.page_levels.at = rec.soft_delta.at = -(1ll << 40);
    for (int i = 0; i < RLT_ENTRIES; i++) {
        rec.rlt[i] = RLT_INVALID;
        rec.rlt_hist[i] = RLT_INVALID;
        rec.rlt_sweep_at[i] = -(1ll << 40);
    }
}

void tkn_rec_time(long long cycle)
{
    rec.now = cycle;
    rec.since = cycle;
    settings_poll();
}

static void state_init(rec_state_t *s, int mask, int policy)
{
    memset(s, 0, sizeof *s);
    s->cur_tried = -1;
    s->soft_cw = -1;
    s->pilot = -1;
    s->base_tried = -1;
    s->event_at = rec.now;
    for (int c = 0; c < REC_CWS; c++) {
        if (!((mask >> c) & 1))
            continue;
        s->cw[c].phase = policy == TKN_POLICY_AUTO ? CW_FIRST : CW_FAILING;
        s->cw[c].decode_due = 0;
    }
    s->step = policy == TKN_POLICY_AUTO ? S_FIRST : S_SOFT_START;
}

int tkn_rec_job(int job, int die, int row, int ptype, int mask, int policy, int lut)
{
    rec_page_t *page;

    rec.msg[0] = 0;
    if (job < 0)
        return -1;
    if (job >= rec.capacity) {
        int capacity = rec.capacity ? rec.capacity : 64;
        while (capacity <= job)
            capacity *= 2;
        rec.pages = (rec_page_t **)realloc(rec.pages, sizeof(rec_page_t *) * (size_t)capacity);
        if (!rec.pages)
            abort();
        for (int j = rec.capacity; j < capacity; j++)
            rec.pages[j] = NULL;
        rec.capacity = capacity;
    }
    page_free(job);
    page = (rec_page_t *)calloc(1, sizeof *page);
    if (!page)
        abort();
    page->die = die & 7;
    page->row = row & 0xFFFFFF;
    page->ptype = ptype & 3;
    page->mask = mask & 0xFF;
    page->policy = policy;
    page->lut = lut & 7;
    page->pairs = policy == TKN_POLICY_AUTO ? 3 : policy - TKN_POLICY_SOFT1 + 1;
    page->nstates = 1;
    page->rlt_open = rlt_now(page->die, page->row);
    page->rlt_hist_open = rec.rlt_hist[rlt_index(page->die, page->row)];
    state_init(&page->states[0], page->mask, policy);
    rec.pages[job] = page;
    return 0;
}

/* Codewords of a state by phase */
static int phase_mask(const rec_state_t *s, int phase)
{
    int mask = 0;

    for (int c = 0; c < REC_CWS; c++)
        if (s->cw[c].phase == phase)
            mask |= 1 << c;
    return mask;
}

static int hard_room(const rec_state_t *s, int mask)
{
    int out = 0;

    for (int c = 0; c < REC_CWS; c++)
        if (((mask >> c) & 1) && s->cw[c].hard < TKN_REC_HARD_CAP)
            out |= 1 << c;
    return out;
}

/* A retry entry equals a tried set when the two agree on every level of the walk */
static int tried_has(const rec_page_t *page, const rec_state_t *s, uint64_t entry)
{
    uint64_t want = off_mask(entry, s->levels, page->ptype);

    for (int t = 0; t < s->ntried; t++)
        if (!s->tried[t].probe && off_mask(s->tried[t].full, s->levels, page->ptype) == want)
            return 1;
    return 0;
}

static void push_alt(const rec_state_t *s, int end, int sense, int mask, uint64_t offsets)
{
    rec_alt_t *alt;

    if (alt_count >= REC_MAX_ALTS) {
        rec_msg("more than %d next reads of one page; ", REC_MAX_ALTS);
        state_overflow = 1;
        return;
    }
    alt = &alt_buf[alt_count++];
    alt->end = end;
    alt->sense = sense;
    alt->mask = mask;
    alt->offsets = offsets;
    memcpy(&alt->st, s, sizeof *s);
}

static void gen(const rec_page_t *page, const rec_state_t *in);
static void note_failing(rec_page_t *page);

/* Emit a hard read; returns 0 when no codeword has room */
static int emit_hard(const rec_page_t *page, const rec_state_t *s, int kind, int code,
                     uint64_t offsets, int candidates)
{
    static rec_state_t t;
    int mask = kind == K_FIRST ? candidates : hard_room(s, candidates);

    if (mask == 0)
        return 0;
    memcpy(&t, s, sizeof t);
    t.step = S_WAIT;
    t.kind = kind;
    t.code = code;
    t.sense = 0;
    /* A repeat sends the set of the read it repeats and counts as sent with it */
    if (!s->repeat) {
        t.req_at = rec.now;
        t.req_since = rec.since;
        t.scan_lo = s->event_at;
    }
    t.mask = mask;
    t.offsets = off_mask(offsets, s->levels, page->ptype);
    for (int c = 0; c < REC_CWS; c++) {
        if (!((mask >> c) & 1))
            continue;
        t.cw[c].reads++;
        t.cw[c].got = 0;
        if (kind != K_FIRST)
            t.cw[c].hard++;
        if (kind == K_FIRST || kind == K_REPEAT1)
            t.cw[c].first_reads++;
    }
    /* Keep each read with its code and full set; probes are marked so that no walk or base uses them */
    if (!s->repeat && (kind == K_FIRST || kind == K_TRACK || kind == K_RETRY || kind == K_PROBE)) {
        int index = -1;
        if (t.ntried < REC_MAX_TRIED) {
            index = t.ntried++;
            memset(&t.tried[index], 0, sizeof t.tried[index]);
            t.tried[index].offsets = t.offsets;
            t.tried[index].full = offsets & 0x00FFFFFFFFFFFFFFull;
            t.tried[index].codes = 1u << code;
            t.tried[index].probe = kind == K_PROBE;
            t.tried[index].scan_lo = t.scan_lo;
            t.tried[index].scan_hi = t.req_since;
        } else {
            rec_msg("more than %d reads of one page; ", REC_MAX_TRIED);
            state_overflow = 1;
        }
        t.cur_tried = index;
    } else if (kind == K_FINAL) {
        t.cur_tried = -1;
    }
    push_alt(&t, 0, 0, mask, t.offsets);
    return 1;
}

static void emit_soft(const rec_page_t *page, const rec_state_t *s, int cw)
{
    static rec_state_t t;
    uint32_t deltas = s->delta;
    int levels = level_mask(s->levels, page->ptype);
    uint64_t offsets = 0;
    int pos = s->soft_pos;

    memcpy(&t, s, sizeof t);
    if (pos > 0) {
        int pair = (pos + 1) / 2;
        int delta = (int)((deltas >> (8 * (pair - 1))) & 0xFFu);
        int sign = (pos & 1) ? -1 : 1;
        for (int l = 0; l < REC_LEVELS; l++)
            if ((levels >> l) & 1)
                offsets = off_set(offsets, l, sat8(off_get(s->centre, l) + sign * delta));
    } else {
        offsets = s->centre;
    }
    t.step = S_WAIT;
    t.kind = K_SOFT;
    t.req_at = rec.now;
    t.req_since = rec.since;
    if (pos == 0)
        t.centre_at = rec.now;
    t.code = s->centre_code;
    t.sense = 1;
    t.mask = 1 << cw;
    t.offsets = off_mask(offsets, s->levels, page->ptype);
    t.cw[cw].reads++;
    t.cw[cw].soft++;
    t.cw[cw].got = 0;
    push_alt(&t, 0, 1, t.mask, t.offsets);
}

/* Final record of a codeword that no later step can save */
static void finalize_fail(rec_state_t *s, int c)
{
    rec_cw_t *cw = &s->cw[c];

    cw->phase = CW_FINAL;
    memset(&cw->rec, 0, sizeof cw->rec);
    cw->rec.status = cw->crc_seen ? TKN_ST_CRC_MISMATCH : TKN_ST_UNCORRECTABLE;
    cw->rec.flags = cw->read_fail ? TKN_FL_READ_FAIL : 0;
    cw->rec.decoder = cw->last_decoder;
    cw->rec.iters = cw->last_iters;
    cw->rec.reads = cw->reads;
    cw->rec.code = REC_CODE_NONE;
}

/* Pick the valley interval; returns the index of its lower point */
int tkn_rec_valley_pick(int probes, const int *ones, const int *have)
{
    int best = 0;
    long best_diff = -1;

    for (int i = 0; i < probes; i++) {
        long diff;
        if (!have[i] || !have[i + 1]) {
            diff = REC_LARGE;
        } else {
            diff = (long)ones[i + 1] - (long)ones[i];
            if (diff < 0)
                diff = -diff;
        }
        if (best_diff < 0 || diff < best_diff) {
            best_diff = diff;
            best = i;
        }
    }
    return best;
}

static int probe_offset(const rec_state_t *s, int level, int index)
{
    int m = index - s->probes / 2;

    return sat8(off_get(s->base, level) + m * s->step_size);
}

static void valley_level_done(rec_state_t *s)
{
    int level = s->levels_of_page[s->lev_i];
    int index = tkn_rec_valley_pick(s->probes, s->probe_ones, s->probe_have);
    int value = sat8(probe_offset(s, level, index) + s->step_size / 2);
    int measured = 0;

    for (int i = 0; i < s->probes; i++)
        measured |= s->probe_have[i] && s->probe_have[i + 1];
    if (!measured)
        value = off_get(s->base, level);

    s->work = off_set(s->work, level, value);
    s->work_full = off_set(s->work_full, level, value);
    s->lev_i++;
    s->probe_done = 0;
    memset(s->probe_have, 0, sizeof s->probe_have);
    memset(s->probe_ones, 0, sizeof s->probe_ones);
}

/* The base point of every level is the pilot's ones count of its best read */
static void start_level(rec_state_t *s)
{
    int centre = s->probes / 2;

    s->probe_done = 1 << centre;
    s->probe_have[centre] = 1;
    s->probe_ones[centre] = s->tried[s->base_tried].ones[s->pilot];
}

/*
 * Best read of one codeword: the earliest of its reads that reached its lowest
 * syndrome weight, probes and the final valley read left out, or -1 when none
 * of its reads was delivered
 */
static int own_centre(const rec_state_t *s, int c)
{
    int best = REC_LARGE;
    int index = -1;

    for (int t = 0; t < s->ntried; t++) {
        if (s->tried[t].have[c] && !s->tried[t].probe && s->tried[t].weight[c] < best) {
            best = s->tried[t].weight[c];
            index = t;
        }
    }
    return index;
}

/* Hard reads valley search needs: P per level of the page type, and the final read */
static int valley_need(const rec_page_t *page, uint32_t split, uint32_t page_levels)
{
    int probes = (int)((split & TKN_RR_SPLIT_PROBES_MASK) >> TKN_RR_SPLIT_PROBES_SHIFT);
    int levels = level_mask(page_levels, page->ptype);
    int count = 0;

    for (int l = 0; l < REC_LEVELS; l++)
        count += (levels >> l) & 1;
    return (probes == 4 ? 4 : 2) * count + 1;
}

static int lowest_failing(const rec_state_t *s)
{
    for (int c = 0; c < REC_CWS; c++)
        if (s->cw[c].phase == CW_FAILING)
            return c;
    return -1;
}

/*
 * Start a step. A tracking, retry or valley step takes RR_SPLIT and
 * PAGE_LEVELS as they were at the page's latest response (event_at), give or
 * take the testbench's slack. A soft sequence latches them and SOFT_DELTA at
 * some cycle after the event that ended the step before, so every value they
 * had since then is allowed.
 */
enum { LATCH_NONE, LATCH_TRACK, LATCH_RETRY, LATCH_VALLEY, LATCH_SOFT };

static void latch_step(const rec_page_t *page, const rec_state_t *s, int which)
{
    uint32_t splits[REC_VER_HISTORY + 1];
    uint32_t levels[REC_VER_HISTORY + 1];
    uint32_t deltas[REC_VER_HISTORY + 1];
    long long from = which == LATCH_SOFT ? s->event_at - REC_TABLE_WINDOW : s->event_at - REC_LATCH_SLACK;
    long long to = which == LATCH_SOFT ? rec.since : s->event_at + REC_LATCH_SLACK;
    int ns = setting_values(&rec.split, from, to, splits);
    int nl = setting_values(&rec.page_levels, from, to, levels);
    int nd = 1;
    rec_state_t *t = (rec_state_t *)malloc(sizeof *t);

    if (!t)
        abort();
    /*
     * A soft sequence of policy auto uses no RR_SPLIT field, and one of a soft
     * policy only TRACK_EN
     */
    if (which == LATCH_SOFT) {
        nd = setting_values(&rec.soft_delta, from, to, deltas);
        if (page->policy == TKN_POLICY_AUTO) {
            splits[0] = s->split;
            ns = 1;
        } else {
            int track = 0;
            for (int i = 0; i < ns; i++)
                track |= 1 << ((splits[i] & TKN_RR_SPLIT_TRACK_EN) != 0);
            ns = 0;
            if (track & 1)
                splits[ns++] = 0;
            if (track & 2)
                splits[ns++] = TKN_RR_SPLIT_TRACK_EN;
        }
    } else {
        deltas[0] = s->delta;
    }
    for (int i = 0; i < ns; i++) {
        for (int j = 0; j < nl; j++) {
            for (int k = 0; k < nd; k++) {
                memcpy(t, s, sizeof *t);
                t->split = splits[i];
                t->levels = levels[j];
                t->delta = deltas[k];
                t->latch_for = which;
                if (which == LATCH_SOFT)
                    t->copy_at = s->event_at;
                gen(page, t);
            }
        }
    }
    free(t);
}

/* One soft sequence alternative of codeword c at a centre */
static void soft_at(const rec_page_t *page, const rec_state_t *s, int c, uint64_t centre, int code,
                    long long scan_lo, long long scan_hi)
{
    static rec_state_t t;

    memcpy(&t, s, sizeof t);
    t.centre_scan_lo = scan_lo;
    t.centre_scan_hi = scan_hi;
    t.step = S_SOFT;
    t.soft_cw = c;
    t.soft_pos = 0;
    t.centre = off_mask(centre, s->levels, page->ptype);
    t.centre_code = code;
    t.cw[c].soft_done = 1;
    emit_soft(page, &t, c);
}

/* Scan the walk's entries on one generation and emit the read it picks */
static void retry_scan(const rec_page_t *page, rec_state_t *s, int retry_max)
{
    int entry;

    for (entry = s->retry_next; entry < retry_max && entry < 16; entry++)
        if (!tried_has(page, s, table_entry(s->gen_now, entry)))
            break;
    if (entry >= retry_max || entry >= 16) {
        s->retry_next = entry;
        s->step = S_VALLEY;
        gen(page, s);
        return;
    }
    s->retry_next = entry + 1;
    if (!emit_hard(page, s, K_RETRY, entry, table_entry(s->gen_now, entry), phase_mask(s, CW_FAILING))) {
        s->step = S_VALLEY;
        gen(page, s);
    }
}

/* Walk the ladder from a state with no open read and emit every possible next request */
static void gen(const rec_page_t *page, const rec_state_t *in)
{
    static int depth;
    rec_state_t *s = (rec_state_t *)malloc(sizeof *s);

    if (!s)
        abort();
    memcpy(s, in, sizeof *s);
    depth++;
    if (depth > 64) {
        rec_msg("ladder model recursion too deep; ");
        goto out;
    }

    for (;;) {
        switch (s->step) {
        case S_WAIT:
        case S_DONE:
            goto out;

        case S_FIRST:
            emit_hard(page, s, K_FIRST, REC_CODE_DEFAULT, 0, page->mask);
            goto out;

        case S_REPEAT:
            if (!emit_hard(page, s, K_REPEAT1, REC_CODE_DEFAULT, 0, s->rep_mask)) {
                for (int c = 0; c < REC_CWS; c++)
                    if ((s->rep_mask >> c) & 1)
                        s->cw[c].phase = CW_FAILING;
                s->step = phase_mask(s, CW_FAILING) ? S_TRACK : S_END;
                continue;
            }
            goto out;

        case S_TRACK: {
            int codes[RLT_CODES + 2];
            int n;
            if (s->latch_for != LATCH_TRACK) {
                latch_step(page, s, LATCH_TRACK);
                goto out;
            }
            if (!rec.has_rlt || !(s->split & TKN_RR_SPLIT_TRACK_EN)) {
                s->step = S_RETRY;
                s->retry_next = 0;
                continue;
            }
            n = rlt_lookup(page->die, page->row, codes);
            for (int i = 0; i < n; i++) {
                if (codes[i] == RLT_CODES) {
                    /* A miss: the walk starts */
                    static rec_state_t t;
                    memcpy(&t, s, sizeof t);
                    t.step = S_RETRY;
                    t.retry_next = 0;
                    gen(page, &t);
                }
                if (codes[i] < RLT_CODES) {
                    uint64_t values[REC_MAX_VALUES];
                    int nv = code_values(page->die, codes[i], s->event_at, values);
                    for (int v = 0; v < nv; v++) {
                        if (!emit_hard(page, s, K_TRACK, codes[i], values[v], phase_mask(s, CW_FAILING))) {
                            static rec_state_t t;
                            memcpy(&t, s, sizeof t);
                            t.step = S_RETRY;
                            t.retry_next = 0;
                            gen(page, &t);
                        }
                    }
                }
            }
            goto out;
        }

        case S_RETRY: {
            int retry_max;
            int first;
            long long lo;
            long long hi;
            if (s->latch_for != LATCH_RETRY) {
                latch_step(page, s, LATCH_RETRY);
                goto out;
            }
            retry_max = (int)(s->split & TKN_RR_SPLIT_RETRY_MAX_MASK);
            if (s->retry_next >= retry_max || s->retry_next >= 16) {
                s->step = S_VALLEY;
                continue;
            }
            /* Stop the walk early to keep room for valley search */
            first = lowest_failing(s);
            if (first >= 0 &&
                TKN_REC_HARD_CAP - s->cw[first].hard - 1 < valley_need(page, s->split, s->levels)) {
                s->step = S_VALLEY;
                continue;
            }

            /* One scan reads one table generation, from the entry after the walk's last read */
            gen_range(s->event_at, rec.since, &lo, &hi);
            for (long long g = lo; g <= hi; g++) {
                static rec_state_t t;
                memcpy(&t, s, sizeof t);
                t.gen_now = (int)g;
                retry_scan(page, &t, retry_max);
            }
            goto out;
        }

        case S_VALLEY: {
            int best = REC_LARGE;
            int levels;
            int probes;
            if (s->latch_for != LATCH_VALLEY) {
                latch_step(page, s, LATCH_VALLEY);
                goto out;
            }
            levels = level_mask(s->levels, page->ptype);
            probes = (int)((s->split & TKN_RR_SPLIT_PROBES_MASK) >> TKN_RR_SPLIT_PROBES_SHIFT);
            s->pilot = lowest_failing(s);
            if (s->pilot < 0) {
                s->step = S_END;
                continue;
            }
            for (int t = 0; t < s->ntried; t++)
                if (s->tried[t].have[s->pilot] && !s->tried[t].probe && s->tried[t].weight[s->pilot] < best)
                    best = s->tried[t].weight[s->pilot];
            if (best == REC_LARGE ||
                TKN_REC_HARD_CAP - s->cw[s->pilot].hard < valley_need(page, s->split, s->levels)) {
                s->step = S_SOFT_START;
                continue;
            }
            s->probes = probes == 4 ? 4 : 2;
            s->step_size = (int)((s->split & TKN_RR_SPLIT_STEP_MASK) >> TKN_RR_SPLIT_STEP_SHIFT);
            s->nlev = 0;
            for (int l = 0; l < REC_LEVELS; l++)
                if ((levels >> l) & 1)
                    s->levels_of_page[s->nlev++] = l;
            s->lev_i = 0;
            /* Take the earliest read that reached the pilot's lowest weight as the base, on the step's levels */
            for (int t = 0; t < s->ntried; t++) {
                if (!s->tried[t].have[s->pilot] || s->tried[t].probe || s->tried[t].weight[s->pilot] != best)
                    continue;
                s->base_tried = t;
                s->base_full = s->tried[t].full;
                s->base = off_mask(s->base_full, s->levels, page->ptype);
                s->work = s->base;
                s->work_full = s->base_full;
                s->step = S_PROBE;
                if (s->nlev > 0)
                    start_level(s);
                break;
            }
            continue;
        }

        case S_PROBE: {
            int all = (1 << (s->probes + 1)) - 1;
            int emitted = 0;
            /* A pilot that succeeds ends the search without a result */
            if (s->cw[s->pilot].phase == CW_FINAL) {
                s->step = S_SOFT_START;
                s->valley_ran = 0;
                continue;
            }
            if (s->lev_i >= s->nlev) {
                s->step = S_FINAL;
                continue;
            }
            if (s->probe_done == all) {
                valley_level_done(s);
                if (s->lev_i < s->nlev)
                    start_level(s);
                continue;
            }
            /* Probe the level in offset order, from -P/2 steps up to +P/2 */
            for (int i = 0; i <= s->probes && !emitted; i++) {
                static rec_state_t t;
                int level = s->levels_of_page[s->lev_i];
                uint64_t offsets;
                if ((s->probe_done >> i) & 1)
                    continue;
                memcpy(&t, s, sizeof t);
                t.probe_m = i;
                t.probe_done |= 1 << i;
                t.probes_issued++;
                offsets = off_set(s->base_full, level, probe_offset(s, level, i));
                if (!emit_hard(page, &t, K_PROBE, REC_CODE_PROBE, offsets,
                               phase_mask(s, CW_FAILING) | (1 << s->pilot))) {
                    t.probes_issued--;
                    t.probes_cut++;
                    t.probe_have[i] = 0;
                    gen(page, &t);
                }
                emitted = 1;
            }
            if (emitted)
                goto out;
            s->step = S_FINAL;
            continue;
        }

        case S_FINAL:
            if (s->probes_issued == 0) {
                s->step = S_SOFT_START;
                continue;
            }
            if (s->cw[s->pilot].phase == CW_FINAL) {
                s->step = S_SOFT_START;
                continue;
            }
            s->valley_ran = 1;
            s->learned_pending = 1;
            if (!emit_hard(page, s, K_FINAL, REC_CODE_LEARNED, s->work_full, phase_mask(s, CW_FAILING))) {
                s->step = S_SOFT_START;
                continue;
            }
            goto out;

        case S_RREPEAT: {
            int candidates = s->rep_mask;
            int kind = s->kind;
            s->repeat = 1;
            if (!emit_hard(page, s, kind, s->code, s->offsets, candidates)) {
                s->repeat = 0;
                s->step = S_END;
                rec_msg("repeat with no room reached the generator; ");
            }
            goto out;
        }

        case S_SOFT_START: {
            int candidates = 0;
            if (!rec.has_soft) {
                s->step = S_END;
                continue;
            }
            for (int c = 0; c < REC_CWS; c++)
                if (s->cw[c].phase == CW_FAILING && !s->cw[c].soft_done && !s->cw[c].decode_due &&
                    s->cw[c].soft < TKN_REC_SOFT_CAP)
                    candidates |= 1 << c;
            if (!candidates) {
                s->step = S_END;
                continue;
            }
            if (s->latch_for != LATCH_SOFT) {
                latch_step(page, s, LATCH_SOFT);
                goto out;
            }
            /* Decode the lowest-index failing codeword first */
            for (int c = 0; c < REC_CWS; c++) {
                if (!((candidates >> c) & 1))
                    continue;
                if (page->policy != TKN_POLICY_AUTO) {
                    /*
                     * Soft policies centre on the tracking entry or the default levels; the
                     * entry may be looked up at any time from the job's admission on
                     */
                    int codes[RLT_CODES + 2];
                    uint64_t since_open = page->rlt_open |
                                          (rec.rlt_hist[rlt_index(page->die, page->row)] & ~page->rlt_hist_open);
                    int n = rec.has_rlt && (s->split & TKN_RR_SPLIT_TRACK_EN) ?
                            rlt_lookup_more(page->die, page->row, since_open, codes) : 0;
                    if (n == 0)
                        codes[n++] = RLT_CODES;
                    for (int i = 0; i < n; i++) {
                        int use = codes[i] == RLT_CODES ? REC_CODE_DEFAULT : codes[i];
                        uint64_t values[REC_MAX_VALUES];
                        int nv = code_values(page->die, use, s->event_at, values);
                        for (int v = 0; v < nv; v++)
                            soft_at(page, s, c, values[v], use, s->event_at, rec.since);
                    }
                } else if (s->valley_ran) {
                    soft_at(page, s, c, s->work_full, REC_CODE_LEARNED, 0, 0);
                } else {
                    int centre = own_centre(s, c);
                    /* Without a best read of its own, take the pilot's, else the default levels */
                    if (centre < 0 && s->pilot >= 0)
                        centre = own_centre(s, s->pilot);
                    /* The centre is the best read's full set as it was read, on the sequence's levels */
                    if (centre < 0)
                        soft_at(page, s, c, 0, REC_CODE_DEFAULT, 0, 0);
                    else
                        for (int code = 0; code < REC_CODE_DEFAULT + 1; code++)
                            if ((s->tried[centre].codes >> code) & 1)
                                soft_at(page, s, c, s->tried[centre].full, code, s->tried[centre].scan_lo,
                                        s->tried[centre].scan_hi);
                }
                break;
            }
            goto out;
        }

        case S_SOFT:
            if (s->cw[s->soft_cw].soft >= TKN_REC_SOFT_CAP) {
                s->cw[s->soft_cw].decode_due = 1;
                s->step = S_SOFT_START;
                s->latch_for = LATCH_NONE;
                continue;
            }
            emit_soft(page, s, s->soft_cw);
            goto out;

        case S_END:
            for (int c = 0; c < REC_CWS; c++)
                if (s->cw[c].phase == CW_FAILING && !s->cw[c].decode_due)
                    finalize_fail(s, c);
            s->step = phase_mask(s, CW_FAILING) ? S_END : S_DONE;
            push_alt(s, 1, -1, 0, 0);
            goto out;

        default:
            rec_msg("ladder model in an unknown step %d; ", s->step);
            goto out;
        }
    }
out:
    depth--;
    free(s);
}

/* Write the levels of the page type to the die's learned set */
static void learned_write_set(const rec_page_t *page, uint32_t page_levels, uint64_t offsets)
{
    uint64_t value = rec.learned[page->die].cur;
    int levels = level_mask(page_levels, page->ptype);

    for (int l = 0; l < REC_LEVELS; l++)
        if ((levels >> l) & 1)
            value = off_set(value, l, off_get(offsets, l));
    ver_write(&rec.learned[page->die], value);
    ver_write(&rec.learned_full[page->die], value);
}

static void learned_write(const rec_page_t *page, const rec_state_t *s)
{
    learned_write_set(page, s->levels, s->work);
}

/* Alternatives of every state of a page */
static int page_alts(const rec_page_t *page)
{
    alt_count = 0;
    for (int i = 0; i < page->nstates; i++)
        gen(page, &page->states[i]);
    return alt_count;
}

static int state_add(rec_state_t *set, int n, const rec_state_t *s)
{
    for (int i = 0; i < n; i++)
        if (memcmp(&set[i], s, sizeof *s) == 0)
            return n;
    if (n >= REC_MAX_STATES) {
        rec_msg("more than %d open interpretations of one page; ", REC_MAX_STATES);
        state_overflow = 1;
        return n;
    }
    memcpy(&set[n], s, sizeof *s);
    return n + 1;
}

/* Settle a page after an event: states that end without a further read finish */
static void settle(rec_page_t *page)
{
    static rec_state_t next[REC_MAX_STATES];
    int n = 0;

    for (int i = 0; i < page->nstates; i++) {
        rec_state_t *s = &page->states[i];
        int has_request = 0;
        alt_count = 0;
        gen(page, s);
        for (int a = 0; a < alt_count; a++) {
            if (alt_buf[a].end) {
                rec_state_t *e = &alt_buf[a].st;
                if (e->learned_pending) {
                    learned_write(page, e);
                    e->learned_pending = 0;
                }
                n = state_add(next, n, e);
            } else {
                has_request = 1;
            }
        }
        if (has_request || alt_count == 0)
            n = state_add(next, n, s);
    }
    memcpy(page->states, next, sizeof(rec_state_t) * (size_t)n);
    page->nstates = n;
}

/*
 * Add a state, joined with one that differs only in the codes of earlier
 * reads, so that a walk whose scans could each have chosen one of several
 * entries with the same set keeps one state per set read rather than one
 * per combination of entries. The codes matter only to a soft centre, which
 * then takes each of them.
 */
static int state_join_add(rec_state_t *set, int n, rec_state_t *s)
{
    static rec_state_t probe;

    s->gen_now = 0;
    for (int i = 0; i < n; i++) {
        if (set[i].ntried != s->ntried)
            continue;
        memcpy(&probe, s, sizeof probe);
        for (int t = 0; t < probe.ntried; t++)
            if (t != probe.cur_tried)
                probe.tried[t].codes = set[i].tried[t].codes;
        if (memcmp(&probe, &set[i], sizeof probe) != 0)
            continue;
        for (int t = 0; t < probe.ntried; t++)
            set[i].tried[t].codes |= s->tried[t].codes;
        return n;
    }
    return state_add(set, n, s);
}

static void describe_alt(const rec_alt_t *alt)
{
    const char *kinds[] = {"first", "repeat", "tracking", "retry", "probe", "valley", "soft"};

    if (alt->end) {
        rec_msg("[no further read] ");
        return;
    }
    rec_msg("[%s sense %d mask 0x%02x offsets 0x%014llx] ", kinds[alt->st.kind], alt->sense,
            alt->mask, (unsigned long long)alt->offsets);
}

int tkn_rec_request(int job, int tag, int sense, int mask, long long offsets,
                    long long valid_since)
{
    static rec_state_t next[REC_MAX_STATES];
    rec_page_t *page = page_of(job);
    uint64_t got = (uint64_t)offsets & 0x00FFFFFFFFFFFFFFull;
    int n = 0;
    int shown = 0;
    int looked = 0;

    rec.msg[0] = 0;
    if (!page) {
        rec_msg("request for a job the recovery model does not follow");
        return -1;
    }
    if (page->desync)
        return 0;
    state_overflow = page->overflow;
    for (int i = 0; i < page->nstates; i++)
        looked |= page->states[i].step == S_TRACK;
    rec.since = valid_since < rec.now ? valid_since : rec.now;
    page_alts(page);
    for (int a = 0; a < alt_count; a++) {
        rec_alt_t *alt = &alt_buf[a];
        if (alt->end || alt->sense != sense || alt->mask != mask || alt->offsets != got)
            continue;
        alt->st.tag = tag;
        if (alt->st.kind == K_FINAL && alt->st.learned_pending) {
            learned_write(page, &alt->st);
            alt->st.learned_pending = 0;
        } else if (alt->st.learned_pending && alt->st.kind == K_SOFT) {
            learned_write(page, &alt->st);
            alt->st.learned_pending = 0;
        }
        if (alt->st.kind != K_FIRST && alt->st.kind != K_REPEAT1)
            page->in_recovery = 1;
        n = state_join_add(next, n, &alt->st);
    }
    rec.since = rec.now;
    if (n == 0) {
        rec_msg("request sense %d mask 0x%02x offsets 0x%014llx does not follow the policy; "
                "expected one of: ", sense, mask, (unsigned long long)got);
        for (int a = 0; a < alt_count && shown < 6; a++, shown++)
            describe_alt(&alt_buf[a]);
        if (alt_count == 0)
            rec_msg("no read at all");
        page->desync = 1;
        return 1;
    }
    memcpy(page->states, next, sizeof(rec_state_t) * (size_t)n);
    page->nstates = n;
    if (state_overflow) {
        rec_msg("the recovery model cannot follow the page");
        page->desync = 1;
        return 1;
    }
    if (getenv("TKN_REC_TRACE")) {
        const char *kinds[] = {"first", "repeat", "tracking", "retry", "probe", "valley", "soft"};
        printf("rec: cycle %lld job %d tag %d offsets 0x%014llx:", rec.now, job, tag, (unsigned long long)got);
        for (int i = 0; i < n; i++)
            printf(" [%s code %d repeat %d]", kinds[next[i].kind], next[i].code, next[i].repeat);
        printf("\n");
    }
    if (looked)
        rec.rlt_met[rlt_index(page->die, page->row)] = 0;
    return 0;
}

/* First request the policy allows next, for drivers that play the design's part */
int tkn_rec_next(int job, int *sense, int *mask, long long *offsets)
{
    rec_page_t *page = page_of(job);

    if (!page || page->desync)
        return 0;
    page_alts(page);
    for (int a = 0; a < alt_count; a++) {
        if (alt_buf[a].end)
            continue;
        *sense = alt_buf[a].sense;
        *mask = alt_buf[a].mask;
        *offsets = (long long)alt_buf[a].offsets;
        return 1;
    }
    return 0;
}

int tkn_rec_soft_pair(int job)
{
    rec_page_t *page = page_of(job);

    if (!page || page->nstates == 0 || page->states[0].kind != K_SOFT)
        return -1;
    return (page->states[0].soft_pos + 1) / 2;
}

int tkn_rec_soft_cw(int job)
{
    rec_page_t *page = page_of(job);

    if (!page || page->nstates == 0 || page->states[0].kind != K_SOFT)
        return -1;
    return page->states[0].soft_cw;
}

/* Outcome of one hard read of a codeword in one state */
static void hard_outcome(rec_page_t *page, rec_state_t *s, int c, const int *info)
{
    rec_cw_t *cw = &s->cw[c];
    int kind = info[0];
    int success = (kind == TKN_MODEL_CLEAN || kind == TKN_MODEL_BF_OK) && info[1];
    int recovery = s->kind != K_FIRST && s->kind != K_REPEAT1;

    cw->got = 1;
    if (s->cur_tried >= 0) {
        rec_tried_t *t = &s->tried[s->cur_tried];
        if (!t->have[c] || info[5] < t->weight[c]) {
            t->weight[c] = info[5];
            t->ones[c] = info[4];
        }
        t->have[c] = 1;
    }
    if (s->kind == K_PROBE && c == s->pilot) {
        s->probe_have[s->probe_m] = 1;
        s->probe_ones[s->probe_m] = info[4];
    }
    if (cw->phase == CW_FINAL)
        return;

    if (kind == TKN_MODEL_ERASED || success) {
        cw->phase = CW_FINAL;
        memset(&cw->rec, 0, sizeof cw->rec);
        cw->rec.reads = cw->reads;
        cw->rec.code = s->code;
        cw->rec.offsets = s->offsets;
        if (kind == TKN_MODEL_ERASED) {
            cw->rec.status = TKN_ST_ERASED;
        } else {
            cw->rec.status = recovery ? TKN_ST_RECOVERED :
                             kind == TKN_MODEL_CLEAN ? TKN_ST_CLEAN : TKN_ST_CORRECTED;
            cw->rec.decoder = kind == TKN_MODEL_CLEAN ? TKN_DEC_NONE : TKN_DEC_BF;
            cw->rec.iters = info[2];
            cw->rec.corr = info[3];
            cw->rec.written = 1;
        }
        return;
    }
    cw->last_decoder = kind == TKN_MODEL_CLEAN ? TKN_DEC_NONE : TKN_DEC_BF;
    cw->last_iters = info[2];
    if (kind != TKN_MODEL_BF_FAIL && !info[1])
        cw->crc_seen = 1;
    if (cw->phase == CW_FIRST)
        cw->phase = CW_FAILING;
    (void)page;
}

void tkn_rec_hard_outcome(int job, int tag, int cw, const int *info)
{
    rec_page_t *page = page_of(job);
    int success = (info[0] == TKN_MODEL_CLEAN || info[0] == TKN_MODEL_BF_OK) && info[1];
    int updated = 0;
    int learned = 0;

    rec.msg[0] = 0;
    if (!page || page->desync || cw < 0 || cw >= REC_CWS)
        return;
    for (int i = 0; i < page->nstates; i++) {
        rec_state_t *s = &page->states[i];
        int was_final = s->cw[cw].phase == CW_FINAL;
        if (s->step != S_WAIT || s->tag != tag || s->sense != 0 || !((s->mask >> cw) & 1))
            continue;
        hard_outcome(page, s, cw, info);
        /* A probe that succeeds writes its offsets to the learned set, so that code 16 names them */
        if (success && !was_final && !learned && s->kind == K_PROBE) {
            learned_write_set(page, s->levels, s->offsets);
            learned = 1;
        }
        if (success && !was_final && !updated && page->track_pending[cw] == 0) {
            if (s->kind == K_TRACK || s->kind == K_RETRY || s->kind == K_PROBE || s->kind == K_FINAL) {
                int code = s->code;
                if (rlt_update_begin(page->die, page->row, code, s->req_since, s->req_at, s->scan_lo,
                                     s->req_since))
                    page->track_pending[cw] = code + 1;
                page->track_begun[cw] = rec.now;
                updated = 1;
            }
        }
    }
    note_failing(page);
}

void tkn_rec_soft_delivered(int job, int tag, int cw)
{
    rec_page_t *page = page_of(job);

    if (!page || page->desync || cw < 0 || cw >= REC_CWS)
        return;
    for (int i = 0; i < page->nstates; i++) {
        rec_state_t *s = &page->states[i];
        if (s->step == S_WAIT && s->tag == tag && s->kind == K_SOFT && s->soft_cw == cw)
            s->cw[cw].got = 1;
    }
}

/* Response of the open read in one state; may fork into two states */
static int response_state(const rec_page_t *page, const rec_state_t *in, int fail,
                          rec_state_t *out)
{
    rec_state_t *s = &out[0];
    int undelivered = 0;
    int n = 1;

    memcpy(s, in, sizeof *s);
    s->event_at = rec.now;
    for (int c = 0; c < REC_CWS; c++) {
        if (!((s->mask >> c) & 1))
            continue;
        if (fail || !s->cw[c].got) {
            undelivered |= 1 << c;
            s->cw[c].read_fail = 1;
        }
    }

    if (s->kind == K_SOFT) {
        int c = s->soft_cw;
        int last = 1 + 2 * page->pairs;
        if (undelivered) {
            if (s->soft_pos == 0) {
                finalize_fail(s, c);
            } else {
                s->cw[c].decode_due = 1;
            }
            s->step = S_SOFT_START;
            s->latch_for = LATCH_NONE;
        } else {
            s->soft_pos++;
            if (s->soft_pos >= last) {
                s->cw[c].decode_due = 1;
                s->step = S_SOFT_START;
                s->latch_for = LATCH_NONE;
            } else {
                s->step = S_SOFT;
            }
        }
        return n;
    }

    if (s->kind == K_FIRST || s->kind == K_REPEAT1) {
        int repeat = 0;
        for (int c = 0; c < REC_CWS; c++) {
            if (!((undelivered >> c) & 1) || s->cw[c].phase == CW_FINAL)
                continue;
            if (s->cw[c].first_reads < 2)
                repeat |= 1 << c;
            else
                s->cw[c].phase = CW_FAILING;
        }
        if (repeat) {
            s->rep_mask = repeat;
            s->step = S_REPEAT;
        } else {
            s->step = phase_mask(s, CW_FAILING) ? S_TRACK : S_END;
        }
        return n;
    }

    /* Hard recovery reads */
    {
        int open = undelivered;
        int kind = s->kind;
        int pilot_bit = kind == K_PROBE && s->pilot >= 0 ? 1 << s->pilot : 0;
        for (int c = 0; c < REC_CWS; c++)
            if (((open >> c) & 1) && s->cw[c].phase != CW_FAILING && !(((pilot_bit >> c) & 1)))
                open &= ~(1 << c);
        if (!s->repeat && kind != K_PROBE && hard_room(s, open)) {
            s->rep_mask = open;
            s->step = S_RREPEAT;
            return n;
        }
        s->repeat = 0;

        /* Continue the walk; a FAIL that is not repeated ends the retry walk */
        switch (kind) {
        case K_TRACK:
            s->step = S_RETRY;
            s->retry_next = 0;
            break;
        case K_RETRY:
            s->step = fail ? S_VALLEY : S_RETRY;
            break;
        case K_PROBE:
            s->step = S_PROBE;
            break;
        default:
            s->step = S_SOFT_START;
            break;
        }
    }
    return n;
}

static int late_response(int job, rec_page_t *page);

int tkn_rec_response(int job, int tag, int fail)
{
    static rec_state_t next[REC_MAX_STATES];
    rec_state_t forks[2];
    rec_page_t *page = page_of(job);
    int n = 0;
    int result = 0;

    rec.msg[0] = 0;
    if (!page) {
        rec_msg("response for tag %d of a page whose last record was written with no read open", tag);
        return -1;
    }
    if (page->desync)
        return 0;
    state_overflow = page->overflow;
    for (int i = 0; i < page->nstates; i++) {
        rec_state_t *s = &page->states[i];
        int count;
        if (s->step != S_WAIT || s->tag != tag) {
            if (s->step == S_WAIT)
                continue;
            n = state_add(next, n, s);
            continue;
        }
        count = response_state(page, s, fail, forks);
        for (int f = 0; f < count; f++) {
            if (forks[f].kind == K_SOFT && forks[f].cw[forks[f].soft_cw].decode_due)
                result = TKN_REC_RSP_DECODE | forks[f].soft_cw;
            n = state_add(next, n, &forks[f]);
        }
    }
    if (n == 0) {
        rec_msg("response for tag %d matches no open read of the page", tag);
        page->desync = 1;
        return -1;
    }
    memcpy(page->states, next, sizeof(rec_state_t) * (size_t)n);
    page->nstates = n;
    settle(page);
    note_failing(page);
    if (state_overflow) {
        rec_msg("the recovery model cannot follow the page");
        page->desync = 1;
        return -1;
    }
    if (page->released)
        return late_response(job, page);
    return result;
}

void tkn_rec_soft_result(int job, int cw, int ok, int crc_ok, int iters, int corr)
{
    rec_page_t *page = page_of(job);
    int updated = 0;

    if (!page || page->desync || cw < 0 || cw >= REC_CWS)
        return;
    for (int i = 0; i < page->nstates; i++) {
        rec_state_t *s = &page->states[i];
        rec_cw_t *w = &s->cw[cw];
        if (!w->decode_due)
            continue;
        w->decode_due = 0;
        s->event_at = rec.now;
        w->last_decoder = TKN_DEC_LSD;
        w->last_iters = iters;
        if (ok && crc_ok) {
            w->phase = CW_FINAL;
            memset(&w->rec, 0, sizeof w->rec);
            w->rec.status = TKN_ST_RECOVERED;
            w->rec.decoder = TKN_DEC_LSD;
            w->rec.iters = iters;
            w->rec.corr = corr;
            w->rec.reads = w->reads;
            w->rec.code = s->centre_code;
            w->rec.offsets = s->centre;
            w->rec.written = 1;
            w->rec.soft_ok = 1;
            if (!updated && page->track_pending[cw] == 0) {
                if (rlt_update_begin(page->die, page->row, s->centre_code, s->copy_at, s->centre_at,
                                     s->centre_scan_lo, s->centre_scan_hi))
                    page->track_pending[cw] = s->centre_code + 1;
                page->track_begun[cw] = rec.now;
                updated = 1;
            }
        } else {
            if (ok)
                w->crc_seen = 1;
            finalize_fail(s, cw);
        }
    }
    state_overflow = 0;
    settle(page);
    page->overflow |= state_overflow;
}

static int record_equal(const rec_record_t *a, const rec_record_t *b)
{
    return memcmp(a, b, sizeof *a) == 0;
}

int tkn_rec_record(int job, int cw, int *fields)
{
    rec_page_t *page = page_of(job);
    rec_record_t seen[REC_MAX_STATES];
    int n = 0;
    int want = fields[0];

    if (!page || cw < 0 || cw >= REC_CWS)
        return 0;
    for (int i = 0; i < page->nstates; i++) {
        const rec_cw_t *w = &page->states[i].cw[cw];
        int dup = 0;
        if (w->phase != CW_FINAL)
            continue;
        for (int j = 0; j < n; j++)
            dup |= record_equal(&seen[j], &w->rec);
        if (!dup)
            seen[n++] = w->rec;
    }
    if (n == 0)
        return 0;
    if (want < 0 || want >= n)
        want = 0;
    fields[TKN_REC_F_STATUS] = seen[want].status;
    fields[TKN_REC_F_FLAGS] = seen[want].flags;
    fields[TKN_REC_F_DECODER] = seen[want].decoder;
    fields[TKN_REC_F_CORR] = seen[want].corr;
    fields[TKN_REC_F_ITERS] = seen[want].iters;
    fields[TKN_REC_F_READS] = seen[want].reads;
    fields[TKN_REC_F_CODE] = seen[want].code;
    fields[TKN_REC_F_OFF_LO] = (int)(uint32_t)seen[want].offsets;
    fields[TKN_REC_F_OFF_HI] = (int)(uint32_t)(seen[want].offsets >> 32);
    fields[TKN_REC_F_WRITTEN] = seen[want].written;
    fields[TKN_REC_F_SOFT] = seen[want].soft_ok;
    return n;
}

static int page_reading(const rec_page_t *page)
{
    for (int i = 0; i < page->nstates; i++)
        if (page->states[i].step == S_WAIT)
            return 1;
    return 0;
}

/*
 * A record was published. After the page's last record the page is kept
 * until the response of its open read, which must then end the page.
 */
void tkn_rec_published(int job, int cw)
{
    rec_page_t *page = page_of(job);
    int code;

    if (!page || cw < 0 || cw >= REC_CWS)
        return;
    code = page->track_pending[cw];
    if (code > 0) {
        rlt_update_end(page->die, page->row, code - 1, page->track_begun[cw]);
        page->track_pending[cw] = -1;
    }
    if (page->nstates > 0)
        page->final[cw] = page->states[0].cw[cw].rec;
    page->published |= 1 << cw;
    if (page->published != page->mask)
        return;
    if (page_reading(page))
        page->released = 1;
    else
        page_free(job);
}

/* Response of a read that was open when the page's last record was written */
static int late_response(int job, rec_page_t *page)
{
    int bad = 0;

    page_alts(page);
    for (int a = 0; a < alt_count; a++)
        bad |= !alt_buf[a].end;
    if (bad)
        rec_msg("response after the page's last record leads to a further read; ");
    for (int i = 0; i < page->nstates; i++) {
        for (int c = 0; c < REC_CWS; c++) {
            const rec_cw_t *w = &page->states[i].cw[c];
            if (!((page->mask >> c) & 1))
                continue;
            if (w->phase != CW_FINAL || w->rec.status != page->final[c].status ||
                w->rec.reads != page->final[c].reads || w->rec.code != page->final[c].code) {
                rec_msg("response after the page's last record changes the outcome of codeword %d; ", c);
                bad = 1;
            }
        }
    }
    if (!page_reading(page))
        page_free(job);
    return bad ? -1 : 0;
}

/* Keep only the states whose record of a codeword matches the published one */
void tkn_rec_keep(int job, int cw, int status, int reads, int code)
{
    rec_page_t *page = page_of(job);
    int n = 0;

    if (!page || cw < 0 || cw >= REC_CWS)
        return;
    for (int i = 0; i < page->nstates; i++) {
        const rec_cw_t *w = &page->states[i].cw[cw];
        if (w->phase == CW_FINAL && w->rec.status == status && w->rec.reads == reads &&
            w->rec.code == code) {
            if (n != i)
                memcpy(&page->states[n], &page->states[i], sizeof page->states[0]);
            n++;
        }
    }
    if (n > 0)
        page->nstates = n;
}

/* Note that a page has a failing codeword, from which on it needs a recovery context */
static void note_failing(rec_page_t *page)
{
    for (int i = 0; i < page->nstates && !page->failing_seen; i++)
        for (int c = 0; c < REC_CWS; c++)
            if (page->states[i].cw[c].phase == CW_FAILING)
                page->failing_seen = 1;
}

/*
 * A page holds a recovery context from the first failing codeword (every
 * codeword of a soft policy) until its last record is written and its last
 * read answered
 */
int tkn_rec_in_context(int job)
{
    rec_page_t *page = page_of(job);

    if (!page)
        return 0;
    return page->policy != TKN_POLICY_AUTO || page->failing_seen || page->in_recovery;
}

int tkn_rec_in_recovery(int job)
{
    rec_page_t *page = page_of(job);

    if (!page)
        return 0;
    for (int i = 0; i < page->nstates; i++)
        if (page->states[i].step != S_DONE)
            return page->in_recovery;
    return 0;
}

int tkn_rec_step_of(int job, int cw)
{
    rec_page_t *page = page_of(job);

    if (!page || page->nstates == 0 || cw < 0 || cw >= REC_CWS)
        return -1;
    return page->states[0].cw[cw].phase;
}

/* Steps that the open choices of a page are in, one bit per step */
int tkn_rec_steps(int job)
{
    rec_page_t *page = page_of(job);
    int steps = 0;

    if (!page)
        return 0;
    for (int i = 0; i < page->nstates; i++)
        steps |= 1 << page->states[i].step;
    return steps;
}

void tkn_rec_descramble(const unsigned short *words, int row, int cw, svBitVecVal *cols)
{
    static uint8_t key[TKN_MODEL_N];
    static uint8_t bits[TKN_MODEL_N];

    tkn_model_keystream(row, cw, key);
    tkn_model_words_to_bits(words, bits);
    for (int j = 0; j < TKN_MODEL_COLS; j++) {
        for (int q = 0; q < 4; q++) {
            svBitVecVal word = 0;
            for (int b = 0; b < 32; b++) {
                int n = TKN_MODEL_Z * j + 32 * q + b;
                word |= (svBitVecVal)((bits[n] ^ key[n]) & 1u) << b;
            }
            cols[4 * j + q] = word;
        }
    }
}

/* Merge one soft read, given as stream words, into the soft-builder model */
void tkn_rec_soft_read(const unsigned short *words, int row, int cw, int pair)
{
    static svBitVecVal cols[4 * TKN_MODEL_COLS];

    tkn_rec_descramble(words, row, cw, cols);
    tkn_model_sfb_read(pair, cols, 1);
}

/*
 * Decode the merged bins with one LLR table: result [0] success, [1] CRC
 * match, [2] iterations, [3] corrected bits, [4..11] bits per bin and
 * [12..19] flips per bin of a success, [20] final syndrome weight.
 */
void tkn_rec_soft_decode(unsigned int table_word, int *result, unsigned char *sector,
                         unsigned long long *spill)
{
    static char llr[TKN_MODEL_N];
    static svBitVecVal dec[4 * TKN_MODEL_COLS];
    static uint8_t bits[TKN_MODEL_N];
    int info[8];
    int counts[8];
    int flips[8];

    tkn_model_sfb_spill(spill);
    tkn_model_sfb_llr(table_word, llr);
    memset(info, 0, sizeof info);
    result[0] = tkn_model_lms_decode(llr, dec, info) != 0;
    result[2] = info[1];
    result[20] = info[3];
    for (int j = 0; j < TKN_MODEL_COLS; j++)
        for (int k = 0; k < TKN_MODEL_Z; k++)
            bits[TKN_MODEL_Z * j + k] = (uint8_t)((dec[4 * j + k / 32] >> (k % 32)) & 1u);
    tkn_model_info_to_sector(bits, sector);
    result[1] = result[0] && tkn_model_sector_crc_ok(sector);
    result[3] = tkn_model_sfb_stats(dec, counts, flips);
    for (int b = 0; b < 8; b++) {
        result[4 + b] = counts[b];
        result[12 + b] = flips[b];
    }
}
