/* Takin-ECC recovery-policy model */

#ifndef TKN_MODEL_REC_H
#define TKN_MODEL_REC_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Hard and soft read caps per codeword */
#define TKN_REC_HARD_CAP 16
#define TKN_REC_SOFT_CAP 7

/* Most cycles from the end of a retry-table commit's access phase to its take */
#define TKN_REC_COMMIT_BOUND 80

/* Fields of an expected completion record (tkn_rec_record) */
#define TKN_REC_F_STATUS   0
#define TKN_REC_F_FLAGS    1
#define TKN_REC_F_DECODER  2
#define TKN_REC_F_CORR     3
#define TKN_REC_F_ITERS    4
#define TKN_REC_F_READS    5
#define TKN_REC_F_CODE     6
#define TKN_REC_F_OFF_LO   7
#define TKN_REC_F_OFF_HI   8
#define TKN_REC_F_WRITTEN  9
#define TKN_REC_F_SOFT     10
#define TKN_REC_FIELDS     11

/* Return bits of tkn_rec_response */
#define TKN_REC_RSP_DECODE 0x100

/*
 * Every call names the job by its testbench id. Time is the cycle count of
 * the testbench, used for the windows in which a table change, a setting or
 * a tracking sweep may or may not be seen by a request. A retry commit is
 * reported when its write ends, and the testbench may narrow the cycles of
 * its take with tkn_rec_retry_taken once it has read TABLE_COMMIT. Stamps
 * are kept for the testbench's calls and no longer order anything.
 */
void tkn_rec_reset(int has_soft, int has_rlt);
void tkn_rec_time(long long cycle);
void tkn_rec_stamp(long long stamp);
int tkn_rec_job(int job, int die, int row, int ptype, int mask, int policy, int lut);
int tkn_rec_request(int job, int tag, int sense, int mask, long long offsets,
                    long long valid_since);
int tkn_rec_next(int job, int *sense, int *mask, long long *offsets);
int tkn_rec_soft_pair(int job);
int tkn_rec_soft_cw(int job);
void tkn_rec_hard_outcome(int job, int tag, int cw, const int *info);
void tkn_rec_soft_delivered(int job, int tag, int cw);
int tkn_rec_response(int job, int tag, int fail);
void tkn_rec_soft_result(int job, int cw, int ok, int crc_ok, int iters, int corr);
int tkn_rec_record(int job, int cw, int *fields);
void tkn_rec_published(int job, int cw);
void tkn_rec_keep(int job, int cw, int status, int reads, int code);
int tkn_rec_in_recovery(int job);
int tkn_rec_in_context(int job);
int tkn_rec_step_of(int job, int cw);
int tkn_rec_steps(int job);
const char *tkn_rec_message(void);

/* Tracking cache, learned sets and retry table */
void tkn_rec_rlt_flush(int die);
void tkn_rec_rlt_age(void);
void tkn_rec_rlt_period(int period);
void tkn_rec_retry_commit(void);
void tkn_rec_retry_taken(long long lo, long long hi);
int tkn_rec_commit_bound(void);
void tkn_rec_rlt_met(int die, int row);
int tkn_rec_rlt_state(int die, int row);
long long tkn_rec_learned(int die);
long long tkn_rec_learned_full(int die);
int tkn_rec_learned_sure(int die);

/* Valley-search arithmetic on the pilot's ones counts */
int tkn_rec_valley_pick(int probes, const int *ones, const int *have);

/* Descrambled column blocks of one codeword from its stream words */
void tkn_rec_descramble(const unsigned short *words, int row, int cw, svBitVecVal *cols);

/* Soft reads and the soft decode of the merged bins */
#define TKN_REC_SOFT_RESULT 21
void tkn_rec_soft_read(const unsigned short *words, int row, int cw, int pair);
void tkn_rec_soft_decode(unsigned int table_word, int *result, unsigned char *sector,
                         unsigned long long *spill);

#ifdef __cplusplus
}
#endif

#endif
