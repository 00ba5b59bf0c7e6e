#include <stdlib.h>
#include <string.h>

#include "jrb_qec_model_int.h"

/* OPCODES AND CLASSES */
enum { OPC_X = 0x01, OPC_Y, OPC_Z, OPC_H, OPC_S, OPC_SDG, OPC_SX, OPC_SXDG, OPC_CNOT, OPC_CZ,
       OPC_SWAP, OPC_T, OPC_TDG, OPC_PHASE, OPC_MZ, OPC_MX, OPC_RESET };

enum { CLASS_BAD, CLASS_PAULI, CLASS_CLIFFORD1, CLASS_CLIFFORD2, CLASS_ROTATION, CLASS_MEASURE,
       CLASS_RESET };

enum { MARK_NONE, MARK_IMMEDIATE, MARK_DEFERRED };

#define ERR_NO_STREAM 0
#define ERR_PERFECT 1
#define ERR_FIRST 2
#define ERR_BAD_OP 3
#define ERR_LATE 4
#define ERR_STAMP 5
#define ERR_UNPAIRED 6
#define NERR 7

#define FLIPQ_DEPTH 64
#define USER_INSERTED 1
#define USER_LATE 2

static int op_class(int code)
{
  switch (code) {
    case OPC_X:
    case OPC_Y:
    case OPC_Z: return CLASS_PAULI;
    case OPC_H:
    case OPC_S:
    case OPC_SDG:
    case OPC_SX:
    case OPC_SXDG: return CLASS_CLIFFORD1;
    case OPC_CNOT:
    case OPC_CZ:
    case OPC_SWAP: return CLASS_CLIFFORD2;
    case OPC_T:
    case OPC_TDG:
    case OPC_PHASE: return CLASS_ROTATION;
    case OPC_MZ:
    case OPC_MX: return CLASS_MEASURE;
    case OPC_RESET: return CLASS_RESET;
    default: return CLASS_BAD;
  }
}

static int round_before(uint32_t a, uint32_t b)
{
  return ((a - b) >> 31) & 1u;
}

static void sat_add(uint32_t *counter, uint32_t amount)
{
  uint32_t sum = *counter + amount;

  *counter = sum < *counter ? 0xffffffffu : sum;
}

/* GROWABLE FIFO */
typedef struct {
  uint8_t *data;
  size_t elem;
  int head;
  int count;
  int cap;
} fifo;

static void fifo_init(fifo *f, size_t elem)
{
  memset(f, 0, sizeof(*f));
  f->elem = elem;
}

static void fifo_free(fifo *f)
{
  free(f->data);
  f->data = 0;
  f->head = f->count = f->cap = 0;
}

static void *fifo_at(const fifo *f, int i)
{
  return f->data + f->elem * (size_t)((f->head + i) % f->cap);
}

static void *fifo_push(fifo *f)
{
  if (f->count == f->cap) {
    int cap = f->cap ? 2 * f->cap : 16;
    uint8_t *data = (uint8_t *)malloc(f->elem * (size_t)cap);

    for (int i = 0; i < f->count; i++) memcpy(data + f->elem * (size_t)i, fifo_at(f, i), f->elem);
    free(f->data);
    f->data = data;
    f->head = 0;
    f->cap = cap;
  }
  f->count++;
  return fifo_at(f, f->count - 1);
}

static void fifo_pop(fifo *f)
{
  f->head = (f->head + 1) % f->cap;
  f->count--;
}

static void fifo_clear(fifo *f)
{
  f->head = 0;
  f->count = 0;
}

/* RECORDS */
typedef struct {
  uint32_t round;
  uint32_t stream;
  uint8_t defects[QM_S_MAX];
  uint8_t first;
  uint8_t perfect;
  uint8_t mark;
} layer_t;

typedef struct {
  uint32_t round;
  uint64_t bits;
} row_t;

typedef struct {
  int rows;
  int down_edge;
  int up_edge;
  int passes;
  uint8_t defects[QM_W_MAX * QM_S_MAX];
} window_t;

typedef struct {
  uint64_t op;
  uint8_t cls;
  uint8_t late;
  uint8_t executed;
  uint8_t insert;       /* X inserted ahead of the rotation */
  uint8_t insert_sent;
} op_entry;

typedef struct {
  uint8_t qubit;
  uint8_t basis;
  uint8_t filled;
  uint8_t flip;
  uint16_t seq;
} slot_t;

/* ONE DECODER */
typedef struct {
  layer_t ring[2 * QM_W_MAX];
  int count;
  uint8_t carry[QM_S_MAX];
  uint32_t after_last;   /* round after the last record applied */
  fifo frame_rows;       /* committed rows not yet applied to the frame */
  fifo commit_log;       /* rows not yet read by qm_commit_next */
  fifo window_log;
  uint32_t windows;
  uint32_t defects;
  uint32_t weight;
} decoder_t;

struct qm_block {
  int d;
  int S;
  int W;
  int C;
  int ndata;

  /* front end */
  int random_config[2];
  uint32_t round_next;
  int stream_open;
  uint32_t stream_id;
  int stream_random[2];
  int reference_seen[2];
  int next_first[2];
  uint8_t prev[2][QM_S_MAX];
  fifo close_rounds;     /* streams not yet done, by closing round plus one */

  decoder_t dec[2];

  /* frame unit */
  op_entry *ops;
  int ops_count;
  int ops_cap;
  int fwd;
  int frm;
  int have_prev_stamp;
  uint32_t prev_stamp;
  uint64_t frame_x;
  uint64_t frame_z;

  /* pairing */
  fifo flipq;
  fifo outq;
  fifo meas_out;
  uint32_t discard;
  uint16_t seq;

  /* counters */
  uint32_t err[NERR];
  uint32_t discards;
  uint32_t rounds;
  uint32_t streams_done;
};

static int popcount64(uint64_t x)
{
  int n = 0;

  while (x) {
    x &= x - 1;
    n++;
  }
  return n;
}

/* WINDOWS AND COMMIT */
static void commit_rows(qm_block *b, int type, int rows, int normal)
{
  decoder_t *dec = &b->dec[type];
  window_t *w = (window_t *)fifo_push(&dec->window_log);
  uint8_t corr[QM_W_MAX * QM_NDATA_MAX];
  uint8_t carry[QM_S_MAX];
  int S = b->S;
  int commit;

  /* load, carried flips into row 0 */
  memset(w, 0, sizeof(*w));
  w->rows = rows;
  w->down_edge = dec->ring[0].first;
  w->up_edge = !dec->ring[rows - 1].perfect;
  for (int r = 0; r < rows; r++)
    for (int s = 0; s < S; s++) w->defects[r * S + s] = dec->ring[r].defects[s];
  for (int s = 0; s < S; s++) w->defects[s] ^= dec->carry[s];
  w->passes = qm_decode_window_type(b->d, type, rows, w->down_edge, w->up_edge, w->defects, corr,
                                    carry);

  /* push the committed rows */
  commit = normal ? b->C : rows;
  for (int r = 0; r < commit; r++) {
    row_t row;

    row.round = dec->ring[r].round;
    row.bits = 0;
    for (int q = 0; q < b->ndata; q++)
      if (corr[r * b->ndata + q]) row.bits |= 1ull << q;
    *(row_t *)fifo_push(&dec->frame_rows) = row;
    *(row_t *)fifo_push(&dec->commit_log) = row;
    sat_add(&dec->weight, (uint32_t)popcount64(row.bits));
  }
  sat_add(&dec->windows, 1);

  /* carry over, drop the committed layers */
  for (int s = 0; s < S; s++) dec->carry[s] = normal ? carry[s] : 0;
  memmove(&dec->ring[0], &dec->ring[commit], sizeof(layer_t) * (size_t)(dec->count - commit));
  dec->count -= commit;
}

static void run_windows(qm_block *b, int type)
{
  decoder_t *dec = &b->dec[type];

  for (;;) {
    int end = -1;
    int limit = dec->count < b->W ? dec->count : b->W;

    for (int e = 0; e < limit && end < 0; e++)
      if (dec->ring[e].mark != MARK_NONE) end = e;

    /* a deferred mark on layer W-1 arrived after a normal window started there */
    if (end == b->W - 1 && dec->ring[end].mark == MARK_DEFERRED) end = -1;

    if (end >= 0) commit_rows(b, type, end + 1, 0);
    else if (dec->count >= b->W) commit_rows(b, type, b->W, 1);
    else break;
  }
}

static void mark_last(qm_block *b, int type, uint32_t stream)
{
  decoder_t *dec = &b->dec[type];
  layer_t *last = dec->count ? &dec->ring[dec->count - 1] : 0;

  if (last && last->stream == stream && last->mark == MARK_NONE) last->mark = MARK_DEFERRED;
}

uint32_t qm_frontier(qm_block *b, int type)
{
  decoder_t *dec = &b->dec[type & 1];

  return dec->count ? dec->ring[0].round : dec->after_last;
}

uint32_t qm_round_next(qm_block *b)
{
  return b->round_next;
}

/* FRAME UNIT */
static void frame_flip(qm_block *b, int qubit, int x, int z)
{
  if (x) b->frame_x ^= 1ull << qubit;
  if (z) b->frame_z ^= 1ull << qubit;
}

static int frame_bit(uint64_t bits, int qubit)
{
  return (int)((bits >> qubit) & 1u);
}

static void frame_set(uint64_t *bits, int qubit, int value)
{
  *bits = (*bits & ~(1ull << qubit)) | ((uint64_t)(value & 1) << qubit);
}

static void execute_op(qm_block *b, op_entry *e)
{
  int code = (int)((e->op >> 32) & 0xff);
  int a = (int)((e->op >> 40) & 0x3f);
  int q = (int)((e->op >> 48) & 0x3f);
  int xa = frame_bit(b->frame_x, a);
  int za = frame_bit(b->frame_z, a);
  int xb = frame_bit(b->frame_x, q);
  int zb = frame_bit(b->frame_z, q);

  switch (code) {
    case OPC_X: frame_flip(b, a, 1, 0); break;
    case OPC_Y: frame_flip(b, a, 1, 1); break;
    case OPC_Z: frame_flip(b, a, 0, 1); break;
    case OPC_H:
      frame_set(&b->frame_x, a, za);
      frame_set(&b->frame_z, a, xa);
      break;
    case OPC_S:
    case OPC_SDG: frame_set(&b->frame_z, a, za ^ xa); break;
    case OPC_SX:
    case OPC_SXDG: frame_set(&b->frame_x, a, xa ^ za); break;
    case OPC_CNOT:
      frame_set(&b->frame_x, q, xb ^ xa);
      frame_set(&b->frame_z, a, za ^ zb);
      break;
    case OPC_CZ:
      frame_set(&b->frame_z, a, za ^ xb);
      frame_set(&b->frame_z, q, zb ^ xa);
      break;
    case OPC_SWAP:
      frame_set(&b->frame_x, a, xb);
      frame_set(&b->frame_z, a, zb);
      frame_set(&b->frame_x, q, xa);
      frame_set(&b->frame_z, q, za);
      break;
    case OPC_T:
    case OPC_TDG:
    case OPC_PHASE:
      e->insert = (uint8_t)xa;
      frame_set(&b->frame_x, a, 0);
      break;
    case OPC_MZ:
    case OPC_MX:
      /* fill the oldest unfilled slot */
      for (int i = 0; i < b->flipq.count; i++) {
        slot_t *slot = (slot_t *)fifo_at(&b->flipq, i);

        if (!slot->filled) {
          slot->filled = 1;
          slot->flip = (uint8_t)(code == OPC_MZ ? xa : za);
          break;
        }
      }
      break;
    case OPC_RESET:
      frame_set(&b->frame_x, a, 0);
      frame_set(&b->frame_z, a, 0);
      break;
    default: break;
  }
  e->executed = 1;
}

static uint32_t op_stamp(const op_entry *e)
{
  return (uint32_t)(e->op & 0xffffffffu);
}

static void pair_outcomes(qm_block *b)
{
  while (b->flipq.count && b->outq.count) {
    slot_t *slot = (slot_t *)fifo_at(&b->flipq, 0);
    uint8_t raw;
    uint32_t data;

    if (!slot->filled) break;
    raw = *(uint8_t *)fifo_at(&b->outq, 0);
    data = (uint32_t)((raw ^ slot->flip) & 1) | (uint32_t)(raw & 1) << 1 |
           (uint32_t)slot->basis << 2 | (uint32_t)slot->flip << 3 | (uint32_t)slot->qubit << 8 |
           (uint32_t)slot->seq << 16;
    *(uint32_t *)fifo_push(&b->meas_out) = data;
    fifo_pop(&b->flipq);
    fifo_pop(&b->outq);
  }
}

static void compact_ops(qm_block *b)
{
  int low = b->fwd < b->frm ? b->fwd : b->frm;

  if (low < 256) return;
  memmove(b->ops, b->ops + low, sizeof(op_entry) * (size_t)(b->ops_count - low));
  b->ops_count -= low;
  b->fwd -= low;
  b->frm -= low;
}

static void check_streams_done(qm_block *b)
{
  while (b->close_rounds.count) {
    uint32_t close = *(uint32_t *)fifo_at(&b->close_rounds, 0);

    if (round_before(qm_frontier(b, QM_TYPE_X), close) ||
        round_before(qm_frontier(b, QM_TYPE_Z), close))
      break;
    sat_add(&b->streams_done, 1);
    fifo_pop(&b->close_rounds);
  }
}

/* Run both pointers and the correction rows as far as the rules allow. */
static void settle(qm_block *b)
{
  int changed = 1;

  while (changed) {
    changed = 0;

    /* forward pointer skips Paulis */
    while (b->fwd < b->ops_count && b->ops[b->fwd].cls == CLASS_PAULI) {
      b->fwd++;
      changed = 1;
    }

    /* correction rows of rounds before the op at the frame pointer */
    for (int type = 0; type < 2; type++) {
      fifo *rows = &b->dec[type].frame_rows;

      while (rows->count) {
        row_t *row = (row_t *)fifo_at(rows, 0);

        if (b->frm < b->ops_count && !round_before(row->round, op_stamp(&b->ops[b->frm]))) break;
        if (type == QM_TYPE_X) b->frame_z ^= row->bits;
        else b->frame_x ^= row->bits;
        fifo_pop(rows);
        changed = 1;
      }
    }

    /* op at the frame pointer */
    if (b->frm < b->ops_count) {
      op_entry *e = &b->ops[b->frm];
      uint32_t stamp = op_stamp(e);
      int passed = b->frm < b->fwd || (e->cls == CLASS_ROTATION && b->frm == b->fwd);
      int ready = e->late;

      if (!ready) {
        ready = 1;
        for (int type = 0; type < 2; type++) {
          fifo *rows = &b->dec[type].frame_rows;

          if (round_before(qm_frontier(b, type), stamp)) ready = 0;
          if (rows->count && round_before(((row_t *)fifo_at(rows, 0))->round, stamp)) ready = 0;
        }
      }
      if (passed && ready) {
        execute_op(b, e);
        b->frm++;
        changed = 1;
      }
    }
  }

  pair_outcomes(b);
  check_streams_done(b);
  compact_ops(b);
}

/* FRONT END */
static void apply_record(qm_block *b, int type, uint32_t round, const uint8_t *layer, int first,
                         int perfect, int close_prev, uint32_t prev_stream, int close)
{
  decoder_t *dec = &b->dec[type];

  if (close_prev) mark_last(b, type, prev_stream);
  if (layer) {
    layer_t *l = &dec->ring[dec->count++];
    int events = 0;

    l->round = round;
    l->stream = b->stream_id;
    memcpy(l->defects, layer, (size_t)b->S);
    l->first = (uint8_t)first;
    l->perfect = (uint8_t)perfect;
    l->mark = close ? MARK_IMMEDIATE : MARK_NONE;
    for (int s = 0; s < b->S; s++) events += layer[s];
    sat_add(&dec->defects, (uint32_t)events);
  } else if (close) {
    mark_last(b, type, b->stream_id);
  }
  dec->after_last = round + 1;
  run_windows(b, type);
}

void qm_syndrome(qm_block *b, const uint8_t *outcomes, int first, int final, int perfect,
                 int x_valid, int z_valid)
{
  uint32_t round = b->round_next++;
  uint32_t prev_stream = b->stream_id;
  int close_prev = 0;
  int close = 0;
  int valid[2];

  sat_add(&b->rounds, 1);
  valid[QM_TYPE_X] = x_valid != 0;
  valid[QM_TYPE_Z] = z_valid != 0;

  /* errors and stream state */
  if (perfect && !final) {
    sat_add(&b->err[ERR_PERFECT], 1);
    perfect = 0;
  }
  if (first) {
    if (b->stream_open) {
      sat_add(&b->err[ERR_FIRST], 1);
      close_prev = 1;
      *(uint32_t *)fifo_push(&b->close_rounds) = round;
    }
    b->stream_open = 1;
    b->stream_id++;
    for (int type = 0; type < 2; type++) {
      b->stream_random[type] = b->random_config[type];
      b->reference_seen[type] = 0;
      b->next_first[type] = 0;
      memset(b->prev[type], 0, sizeof(b->prev[type]));
    }
  } else if (!b->stream_open) {
    sat_add(&b->err[ERR_NO_STREAM], 1);
  }
  close = b->stream_open && final;

  /* one record a type */
  for (int type = 0; type < 2; type++) {
    uint8_t bits[QM_S_MAX];
    uint8_t layer[QM_S_MAX];
    int has_layer = 0;
    int layer_first = 0;

    for (int s = 0; s < b->S; s++) bits[s] = outcomes[type * b->S + s] & 1;
    if (b->stream_open && valid[type]) {
      if (b->stream_random[type] && !b->reference_seen[type]) {
        b->reference_seen[type] = 1;
        b->next_first[type] = 1;
      } else {
        for (int s = 0; s < b->S; s++) layer[s] = bits[s] ^ b->prev[type][s];
        has_layer = 1;
        layer_first = b->next_first[type];
        b->next_first[type] = 0;
      }
      memcpy(b->prev[type], bits, (size_t)b->S);
    }
    apply_record(b, type, round, has_layer ? layer : 0, layer_first, close && perfect, close_prev,
                 prev_stream, close);
  }

  if (close) {
    b->stream_open = 0;
    *(uint32_t *)fifo_push(&b->close_rounds) = round + 1;
  }
  settle(b);
}

int qm_commit_next(qm_block *b, int type, uint32_t *round, uint8_t *bits)
{
  fifo *log = &b->dec[type & 1].commit_log;
  row_t *row;

  if (!log->count) return 0;
  row = (row_t *)fifo_at(log, 0);
  if (round) *round = row->round;
  if (bits)
    for (int q = 0; q < b->ndata; q++) bits[q] = (uint8_t)((row->bits >> q) & 1u);
  fifo_pop(log);
  return 1;
}

int qm_window_next(qm_block *b, int type, int *rows, int *down_edge, int *up_edge,
                   uint8_t *defects, int *passes)
{
  fifo *log = &b->dec[type & 1].window_log;
  window_t *w;

  if (!log->count) return 0;
  w = (window_t *)fifo_at(log, 0);
  if (rows) *rows = w->rows;
  if (down_edge) *down_edge = w->down_edge;
  if (up_edge) *up_edge = w->up_edge;
  if (defects) memcpy(defects, w->defects, (size_t)(w->rows * b->S));
  if (passes) *passes = w->passes;
  fifo_pop(log);
  return 1;
}

/* OPS */
void qm_op(qm_block *b, uint64_t op)
{
  int code = (int)((op >> 32) & 0xff);
  int cls = op_class(code);
  int a = (int)((op >> 40) & 0x3f);
  int q = (int)((op >> 48) & 0x3f);
  uint32_t stamp = (uint32_t)(op & 0xffffffffu);
  op_entry *e;

  if (cls == CLASS_BAD || (cls == CLASS_CLIFFORD2 && a == q)) {
    sat_add(&b->err[ERR_BAD_OP], 1);
    return;
  }

  /* effective stamp, then the late rule; a previous stamp the rounds have passed no longer binds */
  if (b->have_prev_stamp && !round_before(b->prev_stamp, b->round_next) &&
      round_before(stamp, b->prev_stamp)) {
    stamp = b->prev_stamp;
    sat_add(&b->err[ERR_STAMP], 1);
  }
  b->have_prev_stamp = 1;
  b->prev_stamp = stamp;

  if (b->ops_count == b->ops_cap) {
    b->ops_cap = b->ops_cap ? 2 * b->ops_cap : 512;
    b->ops = (op_entry *)realloc(b->ops, sizeof(op_entry) * (size_t)b->ops_cap);
  }
  e = &b->ops[b->ops_count++];
  memset(e, 0, sizeof(*e));
  e->op = (op & ~0xffffffffull) | stamp;
  e->cls = (uint8_t)cls;
  e->late = (uint8_t)round_before(stamp, b->round_next);
  if (e->late) sat_add(&b->err[ERR_LATE], 1);
  settle(b);
}

int qm_forward_next(qm_block *b, uint64_t *op, int *user)
{
  op_entry *e;
  uint64_t beat;
  int beat_user;

  settle(b);
  if (b->fwd >= b->ops_count) return 0;
  e = &b->ops[b->fwd];
  beat = e->op;
  beat_user = e->late ? USER_LATE : 0;

  if (e->cls == CLASS_ROTATION) {
    if (!e->executed) return 0;
    if (e->insert && !e->insert_sent) {
      e->insert_sent = 1;
      beat = ((uint64_t)OPC_X << 32) | (e->op & 0xffffffffull) | (e->op & (0x3full << 40));
      if (op) *op = beat;
      if (user) *user = USER_INSERTED;
      return 1;
    }
  } else if (e->cls == CLASS_MEASURE) {
    slot_t *slot;

    if (b->flipq.count >= FLIPQ_DEPTH) return 0;
    slot = (slot_t *)fifo_push(&b->flipq);
    slot->qubit = (uint8_t)((e->op >> 40) & 0x3f);
    slot->basis = (uint8_t)(((e->op >> 32) & 0xff) == OPC_MX);
    slot->filled = 0;
    slot->flip = 0;
    slot->seq = b->seq++;
  }

  b->fwd++;
  if (op) *op = beat;
  if (user) *user = beat_user;
  settle(b);
  return 1;
}

/* OUTCOMES */
void qm_outcome(qm_block *b, int raw)
{
  if (b->discard) {
    b->discard--;
    sat_add(&b->discards, 1);
    return;
  }
  if (b->outq.count >= b->flipq.count) {
    sat_add(&b->err[ERR_UNPAIRED], 1);
    return;
  }
  *(uint8_t *)fifo_push(&b->outq) = (uint8_t)(raw & 1);
  pair_outcomes(b);
}

int qm_meas_next(qm_block *b, uint32_t *data)
{
  if (!b->meas_out.count) return 0;
  if (data) *data = *(uint32_t *)fifo_at(&b->meas_out, 0);
  fifo_pop(&b->meas_out);
  return 1;
}

/* CLEAR, RESET, CONFIG */
void qm_clear(qm_block *b)
{
  b->stream_open = 0;
  for (int type = 0; type < 2; type++) {
    decoder_t *dec = &b->dec[type];

    dec->count = 0;
    memset(dec->carry, 0, sizeof(dec->carry));
    dec->after_last = b->round_next;
    fifo_clear(&dec->frame_rows);
    fifo_clear(&dec->commit_log);
    fifo_clear(&dec->window_log);
  }

  b->ops_count = 0;
  b->fwd = 0;
  b->frm = 0;
  b->have_prev_stamp = 0;
  b->prev_stamp = 0;
  b->frame_x = 0;
  b->frame_z = 0;

  /* slots still waiting for their outcomes */
  b->discard += (uint32_t)(b->flipq.count - b->outq.count);
  fifo_clear(&b->flipq);
  fifo_clear(&b->outq);
  fifo_clear(&b->meas_out);
  b->seq = 0;
  check_streams_done(b);
}

void qm_zero_counters(qm_block *b)
{
  memset(b->err, 0, sizeof(b->err));
  b->discards = 0;
  b->rounds = 0;
  for (int type = 0; type < 2; type++) {
    b->dec[type].windows = 0;
    b->dec[type].defects = 0;
    b->dec[type].weight = 0;
  }
}

void qm_reset(qm_block *b)
{
  b->round_next = 0;
  b->random_config[QM_TYPE_X] = 1;
  b->random_config[QM_TYPE_Z] = 0;
  b->stream_id = 0;
  fifo_clear(&b->close_rounds);
  qm_clear(b);
  b->discard = 0;
  b->streams_done = 0;
  qm_zero_counters(b);
}

void qm_config(qm_block *b, int random_x, int random_z)
{
  b->random_config[QM_TYPE_X] = random_x != 0;
  b->random_config[QM_TYPE_Z] = random_z != 0;
}

qm_block *qm_create(int d)
{
  qm_block *b;

  if (!qm_geom_get(d)) return 0;
  b = (qm_block *)calloc(1, sizeof(*b));
  if (!b) return 0;
  b->d = d;
  b->S = qm_stab_count(d);
  b->W = 2 * d;
  b->C = d;
  b->ndata = d * d;
  fifo_init(&b->close_rounds, sizeof(uint32_t));
  for (int type = 0; type < 2; type++) {
    fifo_init(&b->dec[type].frame_rows, sizeof(row_t));
    fifo_init(&b->dec[type].commit_log, sizeof(row_t));
    fifo_init(&b->dec[type].window_log, sizeof(window_t));
  }
  fifo_init(&b->flipq, sizeof(slot_t));
  fifo_init(&b->outq, sizeof(uint8_t));
  fifo_init(&b->meas_out, sizeof(uint32_t));
  qm_reset(b);
  return b;
}

void qm_destroy(qm_block *b)
{
  if (!b) return;
  fifo_free(&b->close_rounds);
  for (int type = 0; type < 2; type++) {
    fifo_free(&b->dec[type].frame_rows);
    fifo_free(&b->dec[type].commit_log);
    fifo_free(&b->dec[type].window_log);
  }
  fifo_free(&b->flipq);
  fifo_free(&b->outq);
  fifo_free(&b->meas_out);
  free(b->ops);
  free(b);
}

/* FRAME AND COUNTERS */
void qm_frame(qm_block *b, uint64_t *x_bits, uint64_t *z_bits)
{
  if (x_bits) *x_bits = b->frame_x;
  if (z_bits) *z_bits = b->frame_z;
}

uint32_t qm_err_count(qm_block *b, int err)
{
  return err >= 0 && err < NERR ? b->err[err] : 0;
}

uint32_t qm_discards(qm_block *b)
{
  return b->discards;
}

uint32_t qm_defects(qm_block *b, int type)
{
  return b->dec[type & 1].defects;
}

uint32_t qm_weight(qm_block *b, int type)
{
  return b->dec[type & 1].weight;
}

uint32_t qm_windows(qm_block *b, int type)
{
  return b->dec[type & 1].windows;
}

uint32_t qm_rounds(qm_block *b)
{
  return b->rounds;
}

uint32_t qm_streams_done(qm_block *b)
{
  return b->streams_done;
}
