#include <stdlib.h>
#include <string.h>

#include "jrb_model_int.h"

enum { MODE_RB1 = 0, MODE_RB2 = 1, MODE_ASSIGN1 = 2, MODE_ASSIGN2 = 3 };

typedef struct {
  nat_t nat;
  uint8_t partner;
  int start;
} sched_t;

typedef struct {
  /* DESCRIPTOR */
  int mode, mask, ilv_en, ilv_idx, reset_en, job_id, nlen, nseq, shots;
  int qmap[8];
  int len[16];
  unsigned int seed_lo, seed_hi;
  int dur_x90, dur_x180, dur_cz;

  /* WALK */
  long long started;
  int seq, lidx, shot;
  int no_more;
  int last_blk, last_job;

  /* CURRENT BLOCK */
  int blk_valid;
  int *cliffs[8];
  int ncliff[8];
  int recovery[8];
  uint64_t *beats;
  int nbeats;

  /* STATISTICS */
  long long results;
  int r_seq, r_lidx, r_shot;
  int blk_results;
  uint32_t b_shots[8], b_survived[8], b_failed[8], b_missed[8];
  uint32_t a_count[8][16], a_missed[8];
  int abort_req, ended;

  /* RECORD QUEUE */
  uint64_t *rec;
  int8_t *rec_last;
  int rec_head, rec_count, rec_cap;
} job_t;

static int pair_mode(const job_t *job)
{
  return job->mode == MODE_RB2 || job->mode == MODE_ASSIGN2;
}

static int assign_mode(const job_t *job)
{
  return job->mode >= MODE_ASSIGN1;
}

static int ngroups(const job_t *job)
{
  return pair_mode(job) ? 4 : 8;
}

static int enabled(const job_t *job, int g)
{
  return g >= 0 && g < ngroups(job) && ((job->mask >> g) & 1);
}

static int blocks_per_seq(const job_t *job)
{
  if (job->mode == MODE_ASSIGN1)
    return 2;
  if (job->mode == MODE_ASSIGN2)
    return 4;
  return job->nlen;
}

static int block_length(const job_t *job, int lidx)
{
  return assign_mode(job) ? 0 : job->len[lidx & 15];
}

static uint32_t enabled_qubits(const job_t *job)
{
  uint32_t q = 0;
  for (int g = 0; g < ngroups(job); g++)
    if (enabled(job, g)) {
      if (pair_mode(job))
        q |= 1u << job->qmap[2 * g] | 1u << job->qmap[2 * g + 1];
      else
        q |= 1u << job->qmap[g];
    }
  return q;
}

/* DESCRIPTOR */

void *jrb_job_new(int mode, int mask, unsigned int qmap, int ilv_en, int ilv_idx, int reset_en, int job_id,
                  int nlen, int nseq, int shots, unsigned int seed_lo, unsigned int seed_hi)
{
  job_t *job = (job_t *)calloc(1, sizeof *job);
  job->mode = mode & 3;
  job->mask = mask & 255;
  for (int g = 0; g < 8; g++)
    job->qmap[g] = (int)((qmap >> (3 * g)) & 7);
  job->ilv_en = ilv_en != 0;
  job->ilv_idx = ilv_idx;
  job->reset_en = reset_en != 0;
  job->job_id = job_id & 255;
  job->nlen = nlen;
  job->nseq = nseq;
  job->shots = shots;
  job->seed_lo = seed_lo;
  job->seed_hi = seed_hi;
  job->dur_x90 = 8;
  job->dur_x180 = 8;
  job->dur_cz = 16;
  for (int i = 0; i < 8; i++)
    job->recovery[i] = -1;
  return job;
}

void jrb_job_set_len(void *handle, int len_idx, int length)
{
  job_t *job = (job_t *)handle;
  if (len_idx >= 0 && len_idx < 16)
    job->len[len_idx] = length;
}

void jrb_job_set_dur(void *handle, int dur_x90, int dur_x180, int dur_cz)
{
  job_t *job = (job_t *)handle;
  job->dur_x90 = dur_x90;
  job->dur_x180 = dur_x180;
  job->dur_cz = dur_cz;
}

int jrb_job_bad(void *handle)
{
  job_t *job = (job_t *)handle;
  int used = 0;

  if (job->mask == 0)
    return 1;
  if (pair_mode(job) && (job->mask & 0xf0))
    return 1;
  if (!assign_mode(job)) {
    if (job->nlen < 1 || job->nlen > 16)
      return 1;
    for (int i = 0; i < job->nlen; i++)
      if (job->len[i] < 1 || job->len[i] > 4096)
        return 1;
  }
  if (job->nseq < 1 || job->nseq > 256 || job->shots < 1)
    return 1;
  if (job->mode == MODE_RB1 && job->ilv_en && job->ilv_idx >= 24)
    return 1;
  if (job->mode == MODE_RB2 && job->ilv_en && job->ilv_idx >= 11520)
    return 1;
  for (int g = 0; g < ngroups(job); g++) {
    if (!enabled(job, g))
      continue;
    int count = pair_mode(job) ? 2 : 1;
    for (int i = 0; i < count; i++) {
      int q = job->qmap[count * g + i];
      if ((used >> q) & 1)
        return 1;
      used |= 1 << q;
    }
  }
  return 0;
}

long long jrb_job_total_shots(void *handle)
{
  job_t *job = (job_t *)handle;
  return (long long)job->nseq * blocks_per_seq(job) * job->shots;
}

long long jrb_job_shots_started(void *handle)
{
  return ((job_t *)handle)->started;
}

static void free_block(job_t *job)
{
  for (int g = 0; g < 8; g++) {
    free(job->cliffs[g]);
    job->cliffs[g] = NULL;
    job->ncliff[g] = 0;
    job->recovery[g] = -1;
  }
  free(job->beats);
  job->beats = NULL;
  job->nbeats = 0;
  job->blk_valid = 0;
}

void jrb_job_free(void *handle)
{
  job_t *job = (job_t *)handle;
  if (!job)
    return;
  free_block(job);
  free(job->rec);
  free(job->rec_last);
  free(job);
}

/* SEQUENCES */

static void draw_sequences(job_t *job)
{
  int mode2q = pair_mode(job);
  int length = block_length(job, job->lidx);

  for (int g = 0; g < ngroups(job); g++) {
    if (!enabled(job, g))
      continue;
    unsigned int s[4];
    jrb_block_state(job->seed_lo, job->seed_hi, g, job->lidx, job->seq, &s[0], &s[1], &s[2], &s[3]);
    void *lane = jrb_lane_new(mode2q, s[0], s[1], s[2], s[3]);
    int *list = (int *)malloc(sizeof(int) * (size_t)(2 * length + 1));
    int n = 0, product = 0;

    for (int i = 0; i < length; i++) {
      int c = jrb_lane_next(lane);
      int f = c;
      list[n++] = c;
      if (job->ilv_en) {
        list[n++] = job->ilv_idx;
        f = mode2q ? jrb_c2_mul(job->ilv_idx, c) : jrb_c1_mul(job->ilv_idx, c);
      }
      product = mode2q ? jrb_c2_mul(f, product) : jrb_c1_mul(f, product);
    }
    job->recovery[g] = mode2q ? jrb_c2_inv(product) : jrb_c1_inv(product);
    list[n++] = job->recovery[g];
    job->cliffs[g] = list;
    job->ncliff[g] = n;
    jrb_lane_free(lane);
  }
}

/* TIMELINE */

static int duration(const job_t *job, int op)
{
  switch (op) {
  case OP_X90:
  case OP_Y90: return job->dur_x90;
  case OP_X180: return job->dur_x180;
  case OP_CZ: return job->dur_cz;
  default: return 0;
  }
}

/* ops of one group's qubits, in play order, with the final pending vz */
static void expand_group(const job_t *job, int g, sched_t **list, int *count, int *pending)
{
  int pair = pair_mode(job);
  int nq = pair ? 2 : 1;
  int length = block_length(job, job->lidx);
  int cap = assign_mode(job) ? 1 : 9 * (2 * length + 1);
  nat_t buf[2][16];

  for (int i = 0; i < nq; i++) {
    list[i] = (sched_t *)malloc(sizeof(sched_t) * (size_t)cap);
    count[i] = 0;
    pending[i] = 0;
  }

  if (assign_mode(job)) {
    for (int i = 0; i < nq; i++)
      if ((job->lidx >> i) & 1) {
        sched_t item = {{OP_X180, 0}, 0, 0};
        list[i][count[i]++] = item;
      }
    return;
  }

  for (int c = 0; c < job->ncliff[g]; c++) {
    int n[2] = {0, 0};
    if (pair)
      c2_expand(job->cliffs[g][c], pending, buf[0], &n[0], buf[1], &n[1]);
    else
      n[0] = c1_expand(job->cliffs[g][c], &pending[0], buf[0]);
    for (int i = 0; i < nq; i++)
      for (int k = 0; k < n[i]; k++) {
        sched_t item = {buf[i][k], 0, 0};
        if (item.nat.op == OP_CZ)
          item.partner = (uint8_t)job->qmap[2 * g + (1 - i)];
        list[i][count[i]++] = item;
      }
  }
}

/* start times; a CZ waits until both qubits are free */
static int schedule_group(const job_t *job, sched_t **list, const int *count, int nq)
{
  int free_at[2] = {0, 0};
  int pos[2] = {0, 0};

  for (;;) {
    int progress = 0;
    for (int i = 0; i < nq; i++)
      while (pos[i] < count[i] && list[i][pos[i]].nat.op != OP_CZ) {
        list[i][pos[i]].start = free_at[i];
        free_at[i] += duration(job, list[i][pos[i]].nat.op);
        pos[i]++;
        progress = 1;
      }
    if (nq == 2 && pos[0] < count[0] && pos[1] < count[1]) {
      int start = free_at[0] > free_at[1] ? free_at[0] : free_at[1];
      list[0][pos[0]++].start = start;
      list[1][pos[1]++].start = start;
      free_at[0] = free_at[1] = start + job->dur_cz;
      progress = 1;
    }
    if (!progress)
      break;
  }
  return free_at[0] > free_at[1] ? free_at[0] : free_at[1];
}

static uint64_t slot(int op, int vz, int partner)
{
  return (uint64_t)((partner & 7) << 5 | (vz & 3) << 3 | (op & 7));
}

static void build_block(job_t *job)
{
  sched_t *list[8][2];
  int count[8][2], pending[8][2], qubits[8][2];
  int nq = pair_mode(job) ? 2 : 1;
  int t_meas = 0;

  free_block(job);
  if (!assign_mode(job))
    draw_sequences(job);

  for (int g = 0; g < ngroups(job); g++) {
    if (!enabled(job, g))
      continue;
    for (int i = 0; i < nq; i++)
      qubits[g][i] = job->qmap[nq * g + i];
    expand_group(job, g, list[g], count[g], pending[g]);
    int end = schedule_group(job, list[g], count[g], nq);
    if (end > t_meas)
      t_meas = end;
  }

  job->nbeats = t_meas + 1;
  job->beats = (uint64_t *)calloc((size_t)job->nbeats, sizeof(uint64_t));
  for (int g = 0; g < ngroups(job); g++) {
    if (!enabled(job, g))
      continue;
    for (int i = 0; i < nq; i++) {
      int q = qubits[g][i];
      for (int k = 0; k < count[g][i]; k++) {
        sched_t *item = &list[g][i][k];
        job->beats[item->start] |= slot(item->nat.op, item->nat.vz, item->partner) << (8 * q);
      }
      job->beats[t_meas] |= slot(OP_MEAS, pending[g][i], 0) << (8 * q);
      free(list[g][i]);
    }
  }
  job->blk_valid = 1;
}

/* WALK */

int jrb_job_next_shot(void *handle)
{
  job_t *job = (job_t *)handle;
  int nblk = blocks_per_seq(job);

  if (job->no_more || job->abort_req)
    return 0;
  if (job->started > 0) {
    if (++job->shot == job->shots) {
      job->shot = 0;
      if (++job->lidx == nblk) {
        job->lidx = 0;
        job->seq++;
      }
    }
  }
  if (job->seq >= job->nseq || jrb_job_total_shots(job) <= 0) {
    job->no_more = 1;
    return 0;
  }
  if (job->shot == 0 || !job->blk_valid)
    build_block(job);

  job->started++;
  job->last_blk = job->shot == job->shots - 1;
  job->last_job = job->last_blk && job->lidx == nblk - 1 && job->seq == job->nseq - 1;
  if (job->last_job)
    job->no_more = 1;
  return 1;
}

int jrb_shot_seq(void *handle) { return ((job_t *)handle)->seq; }
int jrb_shot_len_idx(void *handle) { return ((job_t *)handle)->lidx; }
int jrb_shot_num(void *handle) { return ((job_t *)handle)->shot; }
int jrb_shot_last_blk(void *handle) { return ((job_t *)handle)->last_blk; }
int jrb_shot_last_job(void *handle) { return ((job_t *)handle)->last_job; }

int jrb_shot_length(void *handle)
{
  job_t *job = (job_t *)handle;
  return block_length(job, job->lidx);
}

int jrb_shot_ncliff(void *handle, int group)
{
  job_t *job = (job_t *)handle;
  return enabled(job, group) ? job->ncliff[group] : 0;
}

int jrb_shot_cliff(void *handle, int group, int i)
{
  job_t *job = (job_t *)handle;
  if (!enabled(job, group) || i < 0 || i >= job->ncliff[group])
    return -1;
  return job->cliffs[group][i];
}

int jrb_shot_recovery(void *handle, int group)
{
  job_t *job = (job_t *)handle;
  return enabled(job, group) ? job->recovery[group] : -1;
}

int jrb_shot_beats(void *handle)
{
  return ((job_t *)handle)->nbeats;
}

long long jrb_shot_beat(void *handle, int t)
{
  job_t *job = (job_t *)handle;
  if (t < 0 || t >= job->nbeats)
    return 0;
  return (long long)job->beats[t];
}

int jrb_shot_tuser(void *handle, int t)
{
  (void)handle;
  return t == 0;
}

int jrb_shot_tlast(void *handle, int t)
{
  return t == ((job_t *)handle)->nbeats - 1;
}

long long jrb_reset_beat(void *handle, int invalid, int states)
{
  job_t *job = (job_t *)handle;
  uint32_t qubits = enabled_qubits(job);
  uint64_t beat = 0;

  if (invalid)
    return 0;
  for (int q = 0; q < 8; q++)
    if (((qubits & (uint32_t)states) >> q) & 1)
      beat |= slot(OP_X180, 0, 0) << (8 * q);
  return (long long)beat;
}

/* RECORDS */

static void push_beat(job_t *job, uint64_t beat, int last)
{
  if (job->rec_count == job->rec_cap) {
    int cap = job->rec_cap ? 2 * job->rec_cap : 64;
    uint64_t *rec = (uint64_t *)malloc(sizeof(uint64_t) * (size_t)cap);
    int8_t *rec_last = (int8_t *)malloc((size_t)cap);
    for (int i = 0; i < job->rec_count; i++) {
      rec[i] = job->rec[(job->rec_head + i) % job->rec_cap];
      rec_last[i] = job->rec_last[(job->rec_head + i) % job->rec_cap];
    }
    free(job->rec);
    free(job->rec_last);
    job->rec = rec;
    job->rec_last = rec_last;
    job->rec_head = 0;
    job->rec_cap = cap;
  }
  int tail = (job->rec_head + job->rec_count) % job->rec_cap;
  job->rec[tail] = beat;
  job->rec_last[tail] = (int8_t)last;
  job->rec_count++;
}

static uint64_t header(int type, int job_id, int group, int aborted)
{
  return (uint64_t)type << 60 | (uint64_t)(job_id & 255) << 52 | (uint64_t)(group & 7) << 49 |
         (uint64_t)(aborted & 1) << 48;
}

static void block_records(job_t *job, int aborted)
{
  int length = block_length(job, job->r_lidx);
  for (int g = 0; g < ngroups(job); g++) {
    if (!enabled(job, g))
      continue;
    uint64_t beat0 = header(1, job->job_id, g, aborted) | (uint64_t)(job->r_seq & 255) << 40 |
                     (uint64_t)(job->r_lidx & 15) << 36 | (uint64_t)(length & 0x1fff) << 16 |
                     (job->b_shots[g] & 0xffff);
    uint64_t beat1 = (uint64_t)(job->b_survived[g] & 0xffff) << 48 | (uint64_t)(job->b_failed[g] & 0xffff) << 32 |
                     (uint64_t)(job->b_missed[g] & 0xffff) << 16;
    push_beat(job, beat0, 0);
    push_beat(job, beat1, 1);
  }
  memset(job->b_shots, 0, sizeof job->b_shots);
  memset(job->b_survived, 0, sizeof job->b_survived);
  memset(job->b_failed, 0, sizeof job->b_failed);
  memset(job->b_missed, 0, sizeof job->b_missed);
  job->blk_results = 0;
}

static void assignment_records(job_t *job, int aborted)
{
  int k = pair_mode(job) ? 16 : 4;
  int nbeats = k == 16 ? 6 : 2;

  for (int g = 0; g < ngroups(job); g++) {
    if (!enabled(job, g))
      continue;
    uint32_t missed = job->a_missed[g] > 255 ? 255 : job->a_missed[g];
    push_beat(job, header(2, job->job_id, g, aborted) | (uint64_t)missed << 40, 0);
    for (int b = 0; b < nbeats; b++) {
      uint64_t beat = 0;
      for (int bit = 0; bit < 64; bit++) {
        int pos = 64 * b + bit;
        int c = pos / 24;
        if (c < k && ((job->a_count[g][c] >> (pos % 24)) & 1))
          beat |= 1ull << bit;
      }
      push_beat(job, beat, b == nbeats - 1);
    }
  }
}

long long jrb_jobend_beat(int job_id, int status, long long shots)
{
  return (long long)(header(3, job_id, 0, 0) | (uint64_t)(status & 15) << 48 | (uint64_t)(shots & 0xffffffffll));
}

static void end_job(job_t *job, int status)
{
  push_beat(job, (uint64_t)jrb_jobend_beat(job->job_id, status, job->started), 1);
  job->ended = 1;
}

/* an abort finishes once every started shot has its result */
static void finish_abort(job_t *job)
{
  if (job->ended || !job->abort_req || job->results < job->started)
    return;
  if (job->started > 0) {
    if (assign_mode(job))
      assignment_records(job, 1);
    else if (job->blk_results > 0)
      block_records(job, 1);
  }
  end_job(job, 1);
}

void jrb_shot_result(void *handle, int invalid, int states)
{
  job_t *job = (job_t *)handle;
  int nblk = blocks_per_seq(job);

  if (job->ended || job->results >= job->started)
    return;

  for (int g = 0; g < ngroups(job); g++) {
    if (!enabled(job, g))
      continue;
    int read;
    if (pair_mode(job))
      read = ((states >> job->qmap[2 * g]) & 1) | ((states >> job->qmap[2 * g + 1]) & 1) << 1;
    else
      read = (states >> job->qmap[g]) & 1;
    if (assign_mode(job)) {
      if (invalid)
        job->a_missed[g]++;
      else
        job->a_count[g][(pair_mode(job) ? 4 : 2) * job->r_lidx + read]++;
    } else if (invalid) {
      job->b_missed[g]++;
    } else {
      job->b_shots[g]++;
      if (read == 0)
        job->b_survived[g]++;
      else
        job->b_failed[g]++;
    }
  }
  job->results++;
  job->blk_results++;

  if (job->r_shot == job->shots - 1) {
    int last = job->r_lidx == nblk - 1 && job->r_seq == job->nseq - 1;
    if (!assign_mode(job))
      block_records(job, 0);
    job->blk_results = 0;
    if (last) {
      if (assign_mode(job))
        assignment_records(job, 0);
      end_job(job, 0);
      return;
    }
    job->r_shot = 0;
    if (++job->r_lidx == nblk) {
      job->r_lidx = 0;
      job->r_seq++;
    }
  } else {
    job->r_shot++;
  }
  finish_abort(job);
}

void jrb_job_abort(void *handle)
{
  job_t *job = (job_t *)handle;
  long long total = jrb_job_total_shots(job);

  /* once the last shot has started the job runs to its normal end */
  if (job->ended || job->abort_req || (total > 0 && job->started >= total))
    return;
  job->abort_req = 1;
  job->no_more = 1;
  finish_abort(job);
}

int jrb_rec_pending(void *handle)
{
  return ((job_t *)handle)->rec_count;
}

long long jrb_rec_pop(void *handle, int *last)
{
  job_t *job = (job_t *)handle;
  if (job->rec_count == 0) {
    *last = -1;
    return 0;
  }
  uint64_t beat = job->rec[job->rec_head];
  *last = job->rec_last[job->rec_head];
  job->rec_head = (job->rec_head + 1) % job->rec_cap;
  job->rec_count--;
  return (long long)beat;
}
