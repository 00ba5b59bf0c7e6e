#ifndef JRB_MODEL_H
#define JRB_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* DPI types: longint is long long, real is double and chandle is void *.
 * The imports are in package jrb_model_dpi. */

/* SINGLE-QUBIT CLIFFORDS */
int jrb_c1_mul(int a, int b);           /* index of C(a) C(b), b applied first */
int jrb_c1_inv(int a);                  /* index of C(a)^-1 */
int jrb_c1_dec(int a);                  /* native decomposition packed as C1_DEC */
int jrb_c1_to_tab(int a);               /* tableau: [1:0] image of X (x,z), [2] its sign, [4:3] image of Z, [5] its sign */

/* TWO-QUBIT CLIFFORDS */
int jrb_c2_mul(int a, int b);           /* index of C(a) C(b), b applied first */
int jrb_c2_inv(int a);                  /* index of C(a)^-1 */
int jrb_c2_to_tab(int idx);             /* tableau: [15:0] columns c1..c4, [19:16] signs r1..r4; -1 if idx is out of range */
int jrb_c2_from_tab(int tab);           /* index of a tableau packed as jrb_c2_to_tab; -1 if not symplectic */
int jrb_c2_emit(int s);                 /* emission entry of symplectic rank s: [1:0] n, [6:2] a1, [11:7] b1, [16:12] a2, [21:17] b2, [25:22] r_t */
int jrb_c2_dec(int idx, int qubit);    /* ops of qubit 0 or 1 in play order: [3:0] count, op i in [6+3i:4+3i]; -1 if idx is out of range */

/* NATIVE OPS ON A PACKED TABLEAU (packed as jrb_c2_to_tab, single-qubit ops on qubit 0 or 1) */
int jrb_tab_identity(void);
int jrb_tab_apply(int tab, int qubit, int op, int vz); /* virtual Z of vz quarter turns, then op, after tab */

/* RANDOM NUMBERS */
void jrb_block_state(unsigned int seed_lo, unsigned int seed_hi, int group, int len_idx, int seq_idx,
                     unsigned int *s0, unsigned int *s1, unsigned int *s2, unsigned int *s3); /* block start state */
unsigned int jrb_xoshiro_next(unsigned int *s0, unsigned int *s1, unsigned int *s2, unsigned int *s3); /* output word, then the state steps */
void *jrb_lane_new(int mode2q, unsigned int s0, unsigned int s1, unsigned int s2, unsigned int s3); /* lane from a start state */
int jrb_lane_next(void *lane);          /* next accepted index */
int jrb_lane_words(void *lane);         /* output words drawn so far */
void jrb_lane_free(void *lane);
int jrb_recovery(int mode2q, int ilv_en, int ilv_idx, int length, unsigned int seed_lo, unsigned int seed_hi,
                 int group, int len_idx, int seq_idx); /* recovery index of one block and group */

/* DEMODULATION AND DISCRIMINATION */
void *jrb_dm_new(unsigned int ftw, unsigned int phase); /* one tone, one window */
void jrb_dm_beat(void *dm, int valid, int x0, int x1, int x2, int x3, int x4, int x5, int wi, int wq); /* next window beat; valid 0 integrates zeros */
double jrb_dm_i(void *dm);              /* I in accumulator units */
double jrb_dm_q(void *dm);              /* Q in accumulator units */
int jrb_dm_over(void *dm);              /* 1 if a running sum has left the 40-bit range */
double jrb_dm_full_scale(void);         /* FS of the accuracy bound, accumulator units */
void jrb_dm_free(void *dm);
int jrb_disc(long long i, long long q, int ci, int cq, int thresh); /* state bit, bit-exact */

/* JOBS AND SHOTS */
/* A scoreboard builds a job as pushed, sets its lengths and durations, and calls
 * jrb_job_next_shot when a shot's TUSER beat appears. Readout results go back in
 * shot order through jrb_shot_result, and the expected records are popped from
 * the job's queue. Beats are independent of TREADY and of the readout. */
void *jrb_job_new(int mode, int mask, unsigned int qmap, int ilv_en, int ilv_idx, int reset_en, int job_id,
                  int nlen, int nseq, int shots, unsigned int seed_lo, unsigned int seed_hi); /* job as pushed; mode and fields as JOB_MODE */
void jrb_job_set_len(void *job, int len_idx, int length); /* JOB_LEN[len_idx], before the first shot */
void jrb_job_set_dur(void *job, int dur_x90, int dur_x180, int dur_cz); /* calibration, before the first shot (default 8, 8, 16) */
int jrb_job_bad(void *job);             /* 1 if PUSH refuses the descriptor, after jrb_job_set_len */
long long jrb_job_total_shots(void *job); /* shots of the whole job */
int jrb_job_next_shot(void *job);       /* advance to the next shot in walk order and count it started; 0 when none is left */
long long jrb_job_shots_started(void *job);
void jrb_job_free(void *job);

int jrb_shot_seq(void *job);            /* sequence index (round in assignment jobs) */
int jrb_shot_len_idx(void *job);        /* length index (prepared state in assignment jobs) */
int jrb_shot_length(void *job);         /* length m (0 in assignment jobs) */
int jrb_shot_num(void *job);            /* shot within its block */
int jrb_shot_last_blk(void *job);       /* last shot of its block */
int jrb_shot_last_job(void *job);       /* last shot of the job */
int jrb_shot_ncliff(void *job, int group); /* Cliffords the group plays, recovery included (0 if disabled or assignment) */
int jrb_shot_cliff(void *job, int group, int i); /* i-th played Clifford, interleaved gates included */
int jrb_shot_recovery(void *job, int group); /* recovery index, -1 if disabled or assignment */
int jrb_shot_beats(void *job);          /* AWG beats of the shot, t_M + 1 */
long long jrb_shot_beat(void *job, int t); /* TDATA of beat t */
int jrb_shot_tuser(void *job, int t);
int jrb_shot_tlast(void *job, int t);
long long jrb_reset_beat(void *job, int invalid, int states); /* TDATA of the active-reset beat; states by physical qubit */

/* RESULT RECORDS */
void jrb_shot_result(void *job, int invalid, int states); /* readout of the current shot, states by physical qubit; queues any records due */
void jrb_job_abort(void *job);          /* no later shot starts; call after the result of every started shot; queues the records due */
int jrb_rec_pending(void *job);         /* record beats queued */
long long jrb_rec_pop(void *job, int *last); /* oldest queued beat and its TLAST; 0 with last -1 if none */
long long jrb_jobend_beat(int job_id, int status, long long shots); /* job-end record of a job dropped by abort */

/* SELF-CHECKS */
int jrb_selftest(int level);            /* model self-checks, number of failures; level 1 adds every two-qubit entry */
int jrb_check_c1_tables(int a, int b, int mul, int inv, int dec); /* 0 if the package entries for (a, b) match the model */

#ifdef __cplusplus
}
#endif

#endif
