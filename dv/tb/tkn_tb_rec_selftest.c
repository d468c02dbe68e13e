/* Recovery-policy model self-test */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "tkn_model.h"
#include "tkn_model_rec.h"
#include "tkn_regs.h"

static int failures;
static int checks;
static int verbose = 0;
/* Report every hard decode as failed, so that valley search runs to its end */
static int force_fail;

static void check(int condition, const char *what)
{
    checks++;
    if (!condition) {
        failures++;
        printf("FAIL %s\n", what);
    }
}

/* Planned FAIL responses: read numbers of one page, counted from 0 */
typedef struct {
    int fail_reads[8];
    int nfail;
    int miss_read;
    int miss_cw;
    /* A register written while read set_read is in flight */
    int set_read;
    int set_addr;
    int set_value;
} plan_t;

typedef struct {
    int reads;
    int hard[8];
    int soft[8];
    int total[8];
    int status[8];
    int code[8];
    int decoder[8];
    long long offsets[8];
    long long last_offsets;
    long long requests[201];
    int error;
} run_t;

static int planned_fail(const plan_t *plan, int read)
{
    for (int i = 0; plan && i < plan->nfail; i++)
        if (plan->fail_reads[i] == read)
            return 1;
    return 0;
}

/* Play the design's part for one page: take the first request the policy allows */
static void run_page(int job, int die, int row, int ptype, int mask, int policy, int lut,
                     const plan_t *plan, run_t *run)
{
    int sense;
    int req_mask;
    long long offsets;
    int tag = job & 31;
    long long cycle = 0;

    memset(run, 0, sizeof *run);
    tkn_rec_job(job, die, row, ptype, mask, policy, lut);
    while (tkn_rec_next(job, &sense, &req_mask, &offsets)) {
        char levels[7];
        int fail = planned_fail(plan, run->reads);
        int response;

        cycle += 20000;
        tkn_rec_time(cycle);
        if (tkn_rec_request(job, tag, sense, req_mask, offsets, cycle) != 0) {
            printf("request refused: %s\n", tkn_rec_message());
            run->error = 1;
            return;
        }
        for (int l = 0; l < 7; l++)
            levels[l] = (char)(offsets >> (8 * l));
        if (plan && plan->set_addr && plan->set_read == run->reads) {
            tkn_model_set_reg(plan->set_addr, plan->set_value);
            tkn_rec_time(cycle + 100);
        }
        if (verbose)
            printf("  read %2d sense %d mask 0x%02x offsets 0x%014llx%s\n", run->reads, sense,
                   req_mask, (unsigned long long)offsets, fail ? " FAIL" : "");
        for (int c = 0; c < 8 && !fail; c++) {
            unsigned short words[TKN_MODEL_WORDS];
            unsigned char sector[TKN_MODEL_SECTOR];
            int info[8];
            if (!((req_mask >> c) & 1))
                continue;
            if (plan && plan->miss_read == run->reads && plan->miss_cw == c)
                continue;
            tkn_model_tlc_read(die, row, ptype, levels, c, words);
            if (sense == 1) {
                tkn_rec_soft_read(words, row, c, tkn_rec_soft_pair(job));
                tkn_rec_soft_delivered(job, tag, c);
            } else {
                tkn_model_read_outcome(words, row, c, sector, info);
                if (force_fail) {
                    info[0] = TKN_MODEL_BF_FAIL;
                    info[1] = 0;
                }
                if (verbose)
                    printf("    cw %d kind %d crc %d iters %d weight %d ones %d\n", c, info[0],
                           info[1], info[2], info[5], info[4]);
                tkn_rec_hard_outcome(job, tag, c, info);
            }
        }
        for (int c = 0; c < 8; c++) {
            if ((req_mask >> c) & 1) {
                run->total[c]++;
                if (sense == 1)
                    run->soft[c]++;
                else if (run->total[c] > 1)
                    run->hard[c]++;
            }
        }
        run->last_offsets = offsets;
        run->requests[run->reads] = offsets;
        response = tkn_rec_response(job, tag, fail);
        if (response < 0) {
            printf("response refused: %s\n", tkn_rec_message());
            run->error = 1;
            return;
        }
        if (response & TKN_REC_RSP_DECODE) {
            int result[TKN_REC_SOFT_RESULT];
            unsigned char sector[TKN_MODEL_SECTOR];
            unsigned long long spill[TKN_MODEL_SPILL_BEATS];
            int cw = response & 7;
            unsigned int table = (unsigned int)tkn_model_get_reg((int)TKN_LLR_ACT(lut));
            tkn_rec_soft_decode(table, result, sector, spill);
            if (verbose)
                printf("    soft decode cw %d: ok %d crc %d iters %d corr %d\n", cw, result[0],
                       result[1], result[2], result[3]);
            tkn_rec_soft_result(job, cw, result[0], result[1], result[2], result[3]);
        }
        tag = (tag + 1) & 31;
        run->reads++;
        if (run->reads > 200)
            break;
    }
    for (int c = 0; c < 8; c++) {
        int fields[TKN_REC_FIELDS];
        if (!((mask >> c) & 1))
            continue;
        fields[0] = 0;
        if (tkn_rec_record(job, c, fields) == 0) {
            printf("job %d cw %d has no final record\n", job, c);
            run->error = 1;
            continue;
        }
        run->status[c] = fields[TKN_REC_F_STATUS];
        run->code[c] = fields[TKN_REC_F_CODE];
        run->decoder[c] = fields[TKN_REC_F_DECODER];
        run->offsets[c] = (long long)(((unsigned long long)(unsigned int)fields[TKN_REC_F_OFF_HI] << 32) |
                                      (unsigned int)fields[TKN_REC_F_OFF_LO]);
        if (verbose)
            printf("  cw %d status %d code %d decoder %d iters %d corr %d reads %d flags 0x%x\n", c,
                   run->status[c], run->code[c], run->decoder[c], fields[TKN_REC_F_ITERS],
                   fields[TKN_REC_F_CORR], fields[TKN_REC_F_READS], fields[TKN_REC_F_FLAGS]);
        if (fields[TKN_REC_F_READS] != run->total[c])
            printf("job %d cw %d: record READS %d, reads issued %d\n", job, c,
                   fields[TKN_REC_F_READS], run->total[c]);
        check(fields[TKN_REC_F_READS] == run->total[c], "record READS equals the reads issued");
        tkn_rec_keep(job, c, fields[TKN_REC_F_STATUS], fields[TKN_REC_F_READS], fields[TKN_REC_F_CODE]);
        tkn_rec_published(job, c);
    }
}

static int caps_ok(const run_t *run)
{
    for (int c = 0; c < 8; c++)
        if (run->hard[c] > TKN_REC_HARD_CAP || run->soft[c] > TKN_REC_SOFT_CAP ||
            run->total[c] > 1 + TKN_REC_HARD_CAP + TKN_REC_SOFT_CAP)
            return 0;
    return 1;
}

/* Valley interval choice, ties and missing probes */
static void test_valley_pick(void)
{
    int ones_a[3] = {100, 140, 150};
    int have_a[3] = {1, 1, 1};
    int ones_b[5] = {300, 200, 150, 140, 160};
    int have_b[5] = {1, 1, 1, 1, 1};
    int ones_c[5] = {300, 200, 190, 180, 170};
    int have_c[5] = {1, 0, 1, 1, 1};
    int ones_d[3] = {100, 110, 120};
    int have_d[3] = {1, 1, 1};
    int have_e[3] = {0, 1, 0};

    printf("valley arithmetic\n");
    check(tkn_rec_valley_pick(2, ones_a, have_a) == 1, "smaller difference in the upper interval");
    check(tkn_rec_valley_pick(4, ones_b, have_b) == 2, "smallest of four differences");
    check(tkn_rec_valley_pick(4, ones_c, have_c) == 2, "a missing probe gives both intervals the largest difference");
    check(tkn_rec_valley_pick(2, ones_d, have_d) == 0, "a tie takes the first interval");
    check(tkn_rec_valley_pick(2, ones_d, have_e) == 0, "every probe missing takes the first interval");
}

/*
 * For each page type, with drift, valley search from the default levels
 * must land near the lowest error rate that the retry step grid can reach.
 */
static void test_valley_per_type(void)
{
    const char *names[4] = {"lower", "middle", "upper", "SLC"};

    printf("valley search per page type\n");
    for (int ptype = 0; ptype < 4; ptype++) {
        run_t run;
        char zero[7] = {0};
        char learned[7];
        double rber_default;
        double rber_valley;
        double rber_best = 1.0;
        int row = 0x2000 + ptype;
        int die = ptype;
        char text[160];

        /* No retry entries, four probes, a wider step on SLC */
        tkn_model_set_reg((int)TKN_RR_SPLIT, ptype == 3 ? 0x01100400 : 0x01080400);
        tkn_model_tlc_config(ptype == 3 ? 4.0 : 2.5, 0.0, 5u + (unsigned int)ptype);
        if (ptype == 3) {
            static unsigned short page[TKN_MODEL_PAGE_WORDS];
            for (int c = 0; c < 8; c++) {
                unsigned char sector[TKN_MODEL_SECTOR];
                tkn_model_make_sector(77u + (unsigned int)c, sector);
                tkn_model_encode(sector, row, c, page + c * TKN_MODEL_WORDS);
            }
            tkn_model_tlc_program(die, row, ptype, page);
        } else {
            tkn_model_tlc_fill_row(die, row, 41u);
        }
        rber_default = tkn_model_tlc_expected_rber(ptype, zero);
        force_fail = 1;
        run_page(100 + ptype, die, row, ptype, 0x01, TKN_POLICY_AUTO, 0, NULL, &run);
        force_fail = 0;
        for (int l = 0; l < 7; l++)
            learned[l] = (char)(tkn_rec_learned(die) >> (8 * l));
        rber_valley = tkn_model_tlc_expected_rber(ptype, learned);
        for (int o = -40; o <= 10; o++) {
            char levels[7];
            double rber;
            for (int l = 0; l < 7; l++)
                levels[l] = (char)o;
            rber = tkn_model_tlc_expected_rber(ptype, levels);
            if (rber < rber_best)
                rber_best = rber;
        }
        printf("  %s page: default %.2e, valley set 0x%014llx %.2e, best common offset %.2e\n",
               names[ptype], rber_default, (unsigned long long)tkn_rec_learned(die), rber_valley,
               rber_best);
        snprintf(text, sizeof text, "%s page: valley set well below the default error rate", names[ptype]);
        check(rber_valley < 0.5 * rber_default, text);
        /* The SLC valley is wide and reaches past the probes, so there it must only be decodable */
        snprintf(text, sizeof text, "%s page: valley set within 3x of the best common offset", names[ptype]);
        check(rber_valley <= 3.0 * rber_best || rber_valley < 5e-4, text);
        check(!run.error && caps_ok(&run), "valley run within caps");
    }
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/* Caps and FAIL rules over many ladder runs with random settings */
static void test_caps(void)
{
    unsigned int seed = 12345;
    int runs = 0;
    int recovered = 0;

    printf("caps and FAIL rules over random ladders\n");
    for (int i = 0; i < 60; i++) {
        run_t run;
        plan_t plan;
        int ptype = i % 3;
        int row = 0x3000 + i;
        int die = i % 8;
        int split;
        seed = seed * 1103515245u + 12345u;
        split = (int)((seed >> 8) & 0xF) | ((((seed >> 12) & 1) ? 4 : 2) << 8) |
                ((int)(2 + ((seed >> 14) & 7)) << 16) | (((seed >> 18) & 1) << 24);
        tkn_model_set_reg((int)TKN_RR_SPLIT, split);
        memset(&plan, 0, sizeof plan);
        plan.nfail = (int)((seed >> 20) % 4);
        for (int f = 0; f < plan.nfail; f++)
            plan.fail_reads[f] = (int)((seed >> (22 + f)) % 24);
        plan.miss_read = (int)((seed >> 26) % 20);
        plan.miss_cw = (int)((seed >> 29) % 2);
        tkn_model_tlc_config(2.5 + 0.02 * i, 40.0, seed);
        tkn_model_tlc_fill_row(die, row, seed);
        run_page(200 + i, die, row, ptype, 0x03, i % 4 == 0 ? TKN_POLICY_SOFT3 : TKN_POLICY_AUTO,
                 i % 8, &plan, &run);
        check(!run.error, "ladder run completes");
        check(caps_ok(&run), "reads within 1 + 16 + 7, hard within 16, soft within 7");
        runs++;
        recovered += run.status[0] == TKN_ST_RECOVERED;
    }
    printf("  %d runs, %d pilot codewords recovered\n", runs, recovered);
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/* RR_SPLIT written during the retry walk: the walk keeps its latch, valley search takes the new value */
static void test_latch(void)
{
    int splits[2] = {0x00080402, 0x00080202};
    int hard_want[2] = {7, 14};

    printf("settings latched per step\n");
    for (int i = 0; i < 2; i++) {
        run_t run;
        plan_t plan;
        int hard = 0;
        char text[120];
        memset(&plan, 0, sizeof plan);
        plan.miss_read = -1;
        plan.set_read = 2;
        plan.set_addr = (int)TKN_RR_SPLIT;
        plan.set_value = splits[i];
        tkn_model_set_reg((int)TKN_RR_SPLIT, 0x00040206);
        tkn_model_tlc_config(2.5, 0.0, 9u);
        tkn_model_tlc_fill_row(6, 0x4000 + i, 9u);
        force_fail = 1;
        run_page(300 + i, 6, 0x4000 + i, 1, 0x01, TKN_POLICY_AUTO, 0, &plan, &run);
        force_fail = 0;
        hard = run.hard[0] + 1;
        snprintf(text, sizeof text, "six retry reads kept, then %s: %d hard reads", i ? "two probes per level" :
                 "four probes without room", hard_want[i]);
        if (hard != hard_want[i])
            printf("  %d hard reads\n", hard);
        check(!run.error && hard == hard_want[i], text);
    }
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/* Two FAILs of retry entry 0 end the walk, and the probes go up in offset order */
static void test_outcomes(void)
{
    run_t run;
    plan_t plan;
    long long want[4] = {0xF8, 0xFC, 0x04, 0x08};
    int ok;

    printf("second FAIL of a retry read and the probe order\n");
    memset(&plan, 0, sizeof plan);
    plan.fail_reads[0] = 1;
    plan.fail_reads[1] = 2;
    plan.nfail = 2;
    plan.miss_read = -1;
    tkn_model_set_reg((int)TKN_RR_SPLIT, 0x00040404);
    tkn_model_tlc_config(2.5, 0.0, 11u);
    tkn_model_tlc_fill_row(5, 0x4800, 11u);
    force_fail = 1;
    run_page(400, 5, 0x4800, 0, 0x01, TKN_POLICY_AUTO, 0, &plan, &run);
    force_fail = 0;
    ok = !run.error && run.reads > 7 && run.requests[1] == run.requests[2];
    for (int i = 0; i < 4 && ok; i++)
        ok = run.requests[3 + i] == want[i];
    if (!ok && run.reads > 7)
        printf("  requests 1 to 7: 0x%014llx 0x%014llx 0x%014llx 0x%014llx 0x%014llx 0x%014llx 0x%014llx\n",
               run.requests[1], run.requests[2], run.requests[3], run.requests[4], run.requests[5],
               run.requests[6], run.requests[7]);
    check(ok, "valley search after the repeat's FAIL, level 1 probed at -8, -4, +4 and +8");
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/* Hand-driven pages for the retry-table commit cases */
static long long clock_now;

static void at(long long cycle)
{
    clock_now = cycle;
    tkn_rec_time(cycle);
}

/* Offsets of a page type's levels all at one value */
static long long common_set(int value, int ptype)
{
    unsigned int levels = (unsigned int)tkn_model_get_reg((int)TKN_PAGE_LEVELS) >> (8 * ptype);
    long long set = 0;

    for (int l = 0; l < 7; l++)
        if ((levels >> l) & 1)
            set |= (long long)(unsigned char)value << (8 * l);
    return set;
}

/* Write the shadow table, one common offset per entry, and commit it */
static void commit_table(const int *values)
{
    for (int e = 0; e < 16; e++) {
        unsigned int v = (unsigned char)values[e];
        tkn_model_set_reg((int)TKN_RETRY_LO(e), (int)(v | v << 8 | v << 16 | v << 24));
        tkn_model_set_reg((int)TKN_RETRY_HI(e), (int)(v | v << 8 | v << 16));
    }
    tkn_model_set_reg((int)TKN_TABLE_COMMIT, (int)TKN_TABLE_COMMIT_RETRY);
    tkn_rec_retry_commit();
}

static int offer(int job, int sense, long long offsets)
{
    return tkn_rec_request(job, job & 31, sense, 1, offsets, clock_now) == 0;
}

/* Outcome and response of the open read of codeword 0: a failed decode of the given weight, or a FAIL */
static int answer(int job, int weight, int fail, long long response_at)
{
    if (!fail) {
        int info[8] = {TKN_MODEL_BF_FAIL, 0, 8, 0, 9000, weight, 0, 0};
        tkn_rec_hard_outcome(job, job & 31, 0, info);
    }
    at(response_at);
    return tkn_rec_response(job, job & 31, fail) >= 0;
}

/* One read offered at the cycle given and answered 1,000 cycles later */
static int hand_read(int job, long long cycle, long long offsets, int weight, int fail)
{
    at(cycle);
    if (!offer(job, 0, offsets))
        return 0;
    return answer(job, weight, fail, cycle + 1000);
}

/*
 * A scan reads one generation: within the bound after a commit the walk may
 * read either table, never a mix, and after it only the new one
 */
static void test_commit_window(void)
{
    int old_table[16];
    int new_table[16];
    int later_table[16];
    long long x;
    long long y;
    long long z;
    long long base = 100000;
    int ok;

    printf("retry scans on one table generation around a commit\n");
    for (int e = 0; e < 16; e++)
        old_table[e] = new_table[e] = later_table[e] = 30 + 2 * e;
    old_table[0] = 0;
    old_table[1] = 10;
    old_table[2] = 20;
    new_table[0] = 40;
    new_table[1] = 0;
    new_table[2] = 20;
    later_table[0] = 50;
    later_table[1] = 0;
    later_table[2] = 20;
    x = common_set(10, 0);
    y = common_set(20, 0);
    z = common_set(40, 0);
    tkn_model_set_reg((int)TKN_RR_SPLIT, 0x00040208);
    at(base);
    commit_table(old_table);
    tkn_rec_retry_taken(base + 1, base + 2);

    /* Pages whose first read is answered before the next commit */
    for (int job = 600; job < 606; job++) {
        at(base + 1000);
        tkn_rec_job(job, 7, 0x7F0000 + job, 0, 0x01, (int)TKN_POLICY_AUTO, 0);
        check(hand_read(job, base + 1100, 0, 300, 0), "first read of a commit-window page");
    }

    /* Commit while their walks start, and requests offered within the bound */
    at(base + 2110);
    commit_table(new_table);
    at(base + 2150);
    check(offer(600, 0, x), "walk on the old table within the bound (entry 1)");
    check(offer(601, 0, z), "walk on the new table within the bound (entry 0)");
    ok = offer(602, 0, y);
    check(!ok, "no scan that skips entry 0 on the old table and entry 1 on the new");

    /* A page whose walk starts past the bound reads the new table only */
    tkn_rec_job(606, 7, 0x7F0606, 0, 0x01, (int)TKN_POLICY_AUTO, 0);
    tkn_rec_job(607, 7, 0x7F0607, 0, 0x01, (int)TKN_POLICY_AUTO, 0);
    at(base + 2200);
    check(offer(606, 0, 0) && answer(606, 300, 0, base + 2110 + TKN_REC_COMMIT_BOUND + 40),
          "first read answered after the bound");
    at(base + 2210);
    check(offer(607, 0, 0) && answer(607, 300, 0, base + 2110 + TKN_REC_COMMIT_BOUND + 40),
          "first read answered after the bound");
    at(clock_now + 50);
    check(!offer(606, 0, x), "no read on the old table after the bound");
    check(offer(607, 0, z), "the new table after the bound");

    /* A take that the testbench saw narrows the window */
    base = clock_now + 5000;
    at(base);
    for (int job = 608; job < 611; job++) {
        tkn_rec_job(job, 7, 0x7F0000 + job, 0, 0x01, (int)TKN_POLICY_AUTO, 0);
        check(offer(job, 0, 0), "first read before the reported take");
    }
    at(base + 1000);
    commit_table(later_table);
    tkn_rec_retry_taken(base + 1003, base + 1005);
    check(answer(608, 300, 0, base + 1001), "first read answered before the take");
    check(answer(609, 300, 0, base + 1020), "first read answered after the take");
    check(answer(610, 300, 0, base + 1020), "first read answered after the take");
    at(base + 1040);
    check(offer(608, 0, z), "the table before the take for a walk that may have scanned before it");
    check(!offer(609, 0, z), "no read on the table before a take seen before the walk started");
    check(offer(610, 0, common_set(50, 0)), "the table of the reported take");
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/*
 * A walk over two commits, each taken while a retry read is in flight: every
 * tried set is the set its read used, so entry 0 read before both commits
 * stands for that set and not for what entry 0 holds later
 */
static void test_commit_tried_sets(void)
{
    int a = -4, b = 10, c = 8, d = -12, e = 14;
    int tables[3][16];
    long long t;

    printf("tried sets of a walk over two commits\n");
    for (int k = 0; k < 3; k++)
        for (int i = 0; i < 16; i++)
            tables[k][i] = 40 + 2 * i;
    tables[0][0] = a;
    tables[1][0] = b;
    tables[1][1] = a;
    tables[1][2] = c;
    memcpy(tables[2], tables[1], sizeof tables[2]);
    tables[2][0] = d;
    tables[2][2] = e;
    tables[2][3] = d;
    tables[2][4] = c;
    tables[2][5] = a;
    tables[2][6] = b;
    tkn_model_set_reg((int)TKN_RR_SPLIT, 0x0004020C);
    t = clock_now + 10000;
    at(t);
    commit_table(tables[0]);
    tkn_rec_retry_taken(t + 1, t + 2);
    tkn_rec_job(620, 4, 0x7E0000, 1, 0x01, (int)TKN_POLICY_AUTO, 0);
    tkn_rec_job(621, 4, 0x7E0001, 1, 0x01, (int)TKN_POLICY_AUTO, 0);
    for (int job = 620; job < 622; job++) {
        check(hand_read(job, t + 1000, 0, 300, 0), "first read of the two-commit walk");
        at(t + 3000);
        check(offer(job, 0, common_set(a, 1)), "entry 0 before the commits");
    }
    at(t + 3500);
    commit_table(tables[1]);
    tkn_rec_retry_taken(t + 3501, t + 3503);
    for (int job = 620; job < 622; job++) {
        check(answer(job, 290, 0, t + 5000), "entry 0 answered");
        at(t + 5100);
        check(offer(job, 0, common_set(c, 1)), "entry 1 skipped as the set read at entry 0, entry 2 read");
    }
    at(t + 5500);
    commit_table(tables[2]);
    tkn_rec_retry_taken(t + 5501, t + 5503);
    for (int job = 620; job < 622; job++)
        check(answer(job, 280, 0, t + 7000), "entry 2 answered");
    at(t + 7100);
    check(!offer(621, 0, common_set(b, 1)), "entry 3 not skipped: entry 0 stands for the set it read");
    check(offer(620, 0, common_set(d, 1)), "entry 3 read, its set never tried");
    check(answer(620, 270, 0, t + 8000), "entry 3 answered");
    at(t + 8100);
    check(offer(620, 0, common_set(b, 1)), "entries 4 and 5 skipped as read at entries 2 and 0, entry 6 read");
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/* Offsets at the given values, level 1 first */
static long long set_of(const int *values)
{
    long long set = 0;

    for (int l = 0; l < 7; l++)
        set |= (long long)(unsigned char)values[l] << (8 * l);
    return set;
}

/* One value on the levels of a level mask, 0 elsewhere */
static long long set_on(int value, unsigned int levels)
{
    long long set = 0;

    for (int l = 0; l < 7; l++)
        if ((levels >> l) & 1)
            set |= (long long)(unsigned char)value << (8 * l);
    return set;
}

/* Reset retry table: -2, +2, -4, +4 and so on, on every level */
static void reset_table(int *table)
{
    for (int e = 0; e < 16; e++)
        table[e] = (e % 2 ? 2 : -2) * (e / 2 + 1);
}

/*
 * First read and retry entries 0 to 7 of a lower page on levels 1 and 5,
 * answered with the lowest syndrome weight at entry 4. PAGE_LEVELS is
 * written to the value given after the request of entry 0, if not 0.
 */
static void walk_to_valley(const int *jobs, int count, long long t, unsigned int new_levels,
                           unsigned int walk_levels)
{
    int table[16];

    reset_table(table);
    for (int j = 0; j < count; j++)
        check(hand_read(jobs[j], t + 1000, 0, 300, 0), "first read");
    for (int e = 0; e < 8; e++) {
        at(t + 3000 + 2000 * e);
        for (int j = 0; j < count; j++)
            check(offer(jobs[j], 0, set_on(table[e], walk_levels)), "retry entry of the walk");
        if (e == 0 && new_levels) {
            tkn_model_set_reg((int)TKN_PAGE_LEVELS, (int)new_levels);
            at(clock_now + 100);
        }
        for (int j = 0; j < count; j++)
            check(answer(jobs[j], e == 4 ? 100 : 200 + e, 0, t + 4000 + 2000 * e), "retry entry answered");
    }
    at(clock_now + 100);
}

/*
 * PAGE_LEVELS moves a lower page from levels 1 and 5 to 2 and 6 during the
 * walk: the valley base is entry 4's full set on levels 2 and 6, and the
 * probes, the final read and the learned set follow it
 */
static void test_valley_base_levels(void)
{
    int table[16];
    int jobs[2] = {650, 651};
    int probes[4][7] = {{0, -10, 0, 0, 0, -6, 0}, {0, -2, 0, 0, 0, -6, 0},
                        {0, -6, 0, 0, 0, -10, 0}, {0, -6, 0, 0, 0, -2, 0}};
    int sent_base[7] = {-6, -4, 0, 0, -6, 0, 0};
    int final[7] = {0, -8, 0, 0, 0, -8, 0};
    long long learned;
    long long t;
    int ok = 1;

    printf("valley base on the levels of the valley step\n");
    tkn_model_set_reg((int)TKN_RR_SPLIT, 0x00040208);
    tkn_model_set_reg((int)TKN_PAGE_LEVELS, (int)TKN_PAGE_LEVELS_RESET);
    reset_table(table);
    t = clock_now + 10000;
    at(t);
    commit_table(table);
    tkn_rec_retry_taken(t + 1, t + 2);
    for (int j = 0; j < 2; j++)
        tkn_rec_job(jobs[j], 4, 0x430000 + j, 0, 0x01, (int)TKN_POLICY_AUTO, 0);
    walk_to_valley(jobs, 2, t, 0x08442A22u, 0x11u);
    check(!offer(651, 0, set_of(sent_base)), "no first probe on the best read as it was sent");
    for (int i = 0; i < 4 && ok; i++) {
        ok = offer(650, 0, set_of(probes[i])) && answer(650, 150, 0, clock_now + 1000);
        at(clock_now + 100);
    }
    check(ok, "probes of levels 2 and 6 around entry 4 taken on those levels");
    check(offer(650, 0, set_of(final)), "final valley read on levels 2 and 6");
    learned = tkn_rec_learned(4);
    check(((learned >> 8) & 0xFF) == 0xF8 && ((learned >> 40) & 0xFF) == 0xF8,
          "valley result written to levels 2 and 6 of the learned set");
    tkn_model_set_reg((int)TKN_PAGE_LEVELS, (int)TKN_PAGE_LEVELS_RESET);
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/* One soft read of codeword 0, delivered and answered; returns the response */
static int soft_read(int job, long long offsets)
{
    int response;

    if (!offer(job, 1, offsets))
        return -1;
    tkn_rec_soft_delivered(job, job & 31, 0);
    at(clock_now + 1000);
    response = tkn_rec_response(job, job & 31, 0);
    at(clock_now + 100);
    return response;
}

/*
 * Valley search on levels 1, 3 and 5, whose final read fails, and a soft
 * sequence that latches levels 1 and 5: the centre and the record carry the
 * valley set on levels 1 and 5 only
 */
static void test_soft_record_levels(void)
{
    int table[16];
    int jobs[2] = {652, 653};
    int valley[7] = {-8, 0, -8, 0, -8, 0, 0};
    int centre[7] = {-8, 0, 0, 0, -8, 0, 0};
    int fields[TKN_REC_FIELDS];
    int sense;
    int mask;
    long long offsets;
    long long last = 0;
    int response = 0;
    int reads = 0;
    long long t;
    long long got;

    printf("soft centre and record on the levels of the soft sequence\n");
    tkn_model_set_reg((int)TKN_RR_SPLIT, 0x00040208);
    tkn_model_set_reg((int)TKN_PAGE_LEVELS, 0x08442A15);
    reset_table(table);
    t = clock_now + 10000;
    at(t);
    commit_table(table);
    tkn_rec_retry_taken(t + 1, t + 2);
    for (int j = 0; j < 2; j++)
        tkn_rec_job(jobs[j], 4, 0x440000 + j, 0, 0x01, (int)TKN_POLICY_AUTO, 0);
    walk_to_valley(jobs, 2, t, 0, 0x15u);

    /* Probes and the final read, PAGE_LEVELS written back once the first probe is sent */
    while (tkn_rec_next(652, &sense, &mask, &offsets) && sense == 0 && reads < 8) {
        for (int j = 0; j < 2; j++)
            check(offer(jobs[j], 0, offsets), "valley read");
        if (reads == 0) {
            tkn_model_set_reg((int)TKN_PAGE_LEVELS, (int)TKN_PAGE_LEVELS_RESET);
            at(clock_now + 10);
        }
        for (int j = 0; j < 2; j++)
            check(answer(jobs[j], 150, 0, clock_now + 1000), "valley read answered");
        at(clock_now + 100);
        last = offsets;
        reads++;
    }
    check(reads == 7 && last == set_of(valley), "six probes, then the final read on levels 1, 3 and 5");
    check(!offer(653, 1, set_of(valley)), "no soft centre on levels the sequence does not use");
    response = soft_read(652, set_of(centre));
    check(response >= 0, "soft centre read on levels 1 and 5");
    while (response >= 0 && !(response & TKN_REC_RSP_DECODE) &&
           tkn_rec_next(652, &sense, &mask, &offsets) && sense == 1)
        response = soft_read(652, offsets);
    check(response >= 0 && (response & TKN_REC_RSP_DECODE), "soft decode due after the offset reads");
    tkn_rec_soft_result(652, 0, 1, 1, 5, 3);
    fields[0] = 0;
    check(tkn_rec_record(652, 0, fields) > 0, "record after the soft success");
    got = (long long)(((unsigned long long)(unsigned int)fields[TKN_REC_F_OFF_HI] << 32) |
                      (unsigned int)fields[TKN_REC_F_OFF_LO]);
    if (fields[TKN_REC_F_CODE] != 16 || got != set_of(centre))
        printf("  record code %d offsets 0x%014llx\n", fields[TKN_REC_F_CODE], (unsigned long long)got);
    check(fields[TKN_REC_F_STATUS] == TKN_ST_RECOVERED && fields[TKN_REC_F_CODE] == 16 &&
          got == set_of(centre), "RECOVERED with code 16 and the centre set as it was sent");
    tkn_model_set_reg((int)TKN_PAGE_LEVELS, (int)TKN_PAGE_LEVELS_RESET);
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/*
 * Entry 0 read at -2, then two commits while it is in flight that put -9 in
 * entry 0 and -2 in entry 1: entry 1 is skipped, since its set was read
 */
static void test_two_commits(void)
{
    int table[16];
    long long t;

    printf("two commits while entry 0 is in flight\n");
    tkn_model_set_reg((int)TKN_RR_SPLIT, 0x00040208);
    tkn_model_set_reg((int)TKN_PAGE_LEVELS, (int)TKN_PAGE_LEVELS_RESET);
    reset_table(table);
    t = clock_now + 10000;
    at(t);
    commit_table(table);
    tkn_rec_retry_taken(t + 1, t + 2);
    for (int job = 654; job < 656; job++) {
        tkn_rec_job(job, 6, 0x560000 + job, 0, 0x01, (int)TKN_POLICY_AUTO, 0);
        check(hand_read(job, t + 1000, 0, 300, 0), "first read");
        at(t + 3000);
        check(offer(job, 0, set_on(-2, 0x11)), "entry 0");
    }
    table[0] = -9;
    table[1] = -2;
    at(t + 3500);
    commit_table(table);
    tkn_rec_retry_taken(t + 3501, t + 3503);
    at(t + 3623);
    commit_table(table);
    tkn_rec_retry_taken(t + 3624, t + 3626);
    for (int job = 654; job < 656; job++)
        check(answer(job, 290, 0, t + 7000), "entry 0 answered 4,000 cycles after its request");
    at(t + 7100);
    check(!offer(655, 0, set_on(-2, 0x11)), "entry 1 not read: its offsets equal the set read at entry 0");
    check(offer(654, 0, set_on(-4, 0x11)), "entry 2 read after entry 1 is skipped");
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/*
 * A best read at retry entry 0, a walk that ends without room for valley
 * search, and one, two or three commits of entry 0 before the first soft read:
 * the soft sequence is centred on the set that was read
 */
static void test_commit_soft_centre(void)
{
    int table[16];
    long long best;
    long long t;

    printf("soft centre after commits that follow the best read\n");
    for (int i = 0; i < 16; i++)
        table[i] = 40 + 2 * i;
    table[0] = -6;
    best = common_set(-6, 1);
    tkn_model_set_reg((int)TKN_RR_SPLIT, 0x00040408);
    for (int commits = 1; commits <= 3; commits++) {
        int job = 630 + 2 * commits;
        t = clock_now + 10000;
        at(t);
        commit_table(table);
        tkn_rec_retry_taken(t + 1, t + 2);
        tkn_rec_job(job, 3, 0x7D0000 + job, 1, 0x01, (int)TKN_POLICY_AUTO, 0);
        tkn_rec_job(job + 1, 3, 0x7D0001 + job, 1, 0x01, (int)TKN_POLICY_AUTO, 0);
        for (int p = job; p < job + 2; p++) {
            check(hand_read(p, t + 100, 0, 300, 0), "first read");
            check(hand_read(p, t + 2000, best, 100, 0), "best read at entry 0");
            check(hand_read(p, t + 4000, common_set(table[1], 1), 200, 0), "entry 1");
            check(hand_read(p, t + 6000, common_set(table[2], 1), 0, 1), "FAIL at entry 2");
            check(hand_read(p, t + 8000, common_set(table[2], 1), 0, 1), "FAIL of its repeat");
        }

        /* Commits of a new entry 0 while the pages wait for the soft decoder */
        for (int k = 0; k < commits; k++) {
            table[0] = 20 + 6 * k + 2 * commits;
            at(t + 10000 + 1000 * k);
            commit_table(table);
            tkn_rec_retry_taken(clock_now + 1, clock_now + 2);
        }
        at(t + 20000);
        check(!offer(job + 1, 1, common_set(table[0], 1)), "no soft centre on entry 0 as committed later");
        check(offer(job, 1, best), commits == 1 ? "soft centre on the best read after one commit" :
              commits == 2 ? "soft centre on the best read after two commits" :
              "soft centre on the best read after three commits");
        table[0] = -6;
    }
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/*
 * A commit written just after the response of the read at entry 0, which
 * entry 1 repeats: neither table lets the next scan read that set again
 */
static void test_commit_no_repeat(void)
{
    int old_table[16];
    int new_table[16];
    long long t;

    printf("no retry read repeats a tried set around a commit\n");
    for (int e = 0; e < 16; e++) {
        old_table[e] = e < 10 ? (e % 3 == 2 ? 0 : -6) : 20 + 2 * e;
        new_table[e] = e < 8 ? (e % 3 == 2 ? 0 : -6) : 30 + 2 * e;
    }
    new_table[0] = 36;
    tkn_model_set_reg((int)TKN_RR_SPLIT, 0x0004020F);
    t = clock_now + 10000;
    at(t);
    commit_table(old_table);
    tkn_rec_job(640, 2, 0x7C0000, 1, 0x01, (int)TKN_POLICY_AUTO, 0);
    tkn_rec_job(641, 2, 0x7C0001, 1, 0x01, (int)TKN_POLICY_AUTO, 0);
    tkn_rec_job(642, 2, 0x7C0002, 1, 0x01, (int)TKN_POLICY_AUTO, 0);
    tkn_rec_job(643, 2, 0x7C0003, 1, 0x01, (int)TKN_POLICY_AUTO, 0);
    for (int job = 640; job < 644; job++) {
        check(hand_read(job, t + 200, 0, 300, 0), "first read");
        at(t + 2000);
        check(offer(job, 0, common_set(-6, 1)), "entry 0");
        check(answer(job, 290, 0, t + 6000), "entry 0 answered");
    }
    at(t + 6014);
    commit_table(new_table);
    at(t + 6025);
    check(!offer(640, 0, common_set(-6, 1)), "no second read of the set read at entry 0");
    check(offer(641, 0, common_set(40, 1)), "entry 10 of the table before the commit");
    check(!offer(642, 0, common_set(36, 1)), "no scan back to entry 0");
    check(offer(643, 0, common_set(46, 1)), "entry 8 of the committed table");
    tkn_model_set_reg((int)TKN_RR_SPLIT, (int)TKN_RR_SPLIT_RESET);
}

/* One page through the whole ladder with its steps printed, for tuning tests */
static void explore(int argc, char **argv)
{
    double retention = argc > 2 ? atof(argv[2]) : 2.0;
    double dose = argc > 3 ? atof(argv[3]) : 0.0;
    int ptype = argc > 4 ? atoi(argv[4]) : 1;
    int policy = argc > 5 ? atoi(argv[5]) : (int)TKN_POLICY_AUTO;
    unsigned int seed = argc > 6 ? (unsigned int)atoi(argv[6]) : 1u;
    char zero[7] = {0};
    run_t run;

    verbose = 1;
    tkn_model_tlc_config(retention, dose, seed);
    tkn_model_tlc_fill_row(0, 0x500, seed);
    printf("retention %.2f dose %.1f page type %d: default RBER %.2e\n", retention, dose, ptype,
           tkn_model_tlc_rber(0, 0x500, ptype, zero));
    run_page(1, 0, 0x500, ptype, 0x0F, policy, 0, NULL, &run);
}

int main(int argc, char **argv)
{
    const char *code = argc > 1 ? argv[1] : "rtl/include/tkn_code.vh";

    if (tkn_model_init(code) != 0) {
        printf("cannot load the code from %s\n", code);
        return 1;
    }
    tkn_rec_reset(1, 1);
    if (argc > 2 && strcmp(argv[2], "--explore") == 0) {
        explore(argc - 1, argv + 1);
        return 0;
    }
    test_valley_pick();
    test_valley_per_type();
    test_caps();
    test_latch();
    test_outcomes();
    test_commit_window();
    test_commit_tried_sets();
    test_commit_soft_centre();
    test_commit_no_repeat();
    test_valley_base_levels();
    test_soft_record_levels();
    test_two_commits();
    printf("%d passed, %d failed\n", checks - failures, failures);
    return failures != 0;
}
