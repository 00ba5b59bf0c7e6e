#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define NQ 8
#define NROW (2 * NQ + 1)
#define NLANE 6
#define SAMPLE_MAX 2047
#define SAMPLE_MIN (-2048)

/* AWG op codes */
enum { OP_NOP = 0, OP_X90 = 1, OP_Y90 = 2, OP_X180 = 3, OP_CZ = 4, OP_MEAS = 5 };

/* C linkage when a simulator builds this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

/* STABILIZER TABLEAU */
/* Rows 0..7 are destabilizers, 8..15 stabilizers, 16 is scratch. */
static uint8_t tx[NROW];
static uint8_t tz[NROW];
static uint8_t tr[NROW];

/* PLANT SETTINGS */
static uint64_t rng_state = 1;
static double error_rate;
static double tone_amp = 200.0;
static double noise_sigma = 40.0;
static double state_phase[2] = {0.0, 2.6};
static unsigned tone_ftw[NQ];
static unsigned tone_phase[NQ];

/* READOUT STATE */
static int readout_state[NQ];
static int readout_on[NQ];

/* STATISTICS */
static long gates_applied;
static long errors_injected;

/* RANDOM NUMBERS */
static uint64_t rng_next(void) {
  rng_state ^= rng_state >> 12;
  rng_state ^= rng_state << 25;
  rng_state ^= rng_state >> 27;
  return rng_state * 0x2545F4914F6CDD1DULL;
}

static double rng_uniform(void) { return (double)(rng_next() >> 11) * (1.0 / 9007199254740992.0); }

static double rng_gauss(void) {
  double u1 = rng_uniform();
  double u2 = rng_uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

/* TABLEAU PRIMITIVES */
static void tab_clear(void) {
  for (int i = 0; i < NROW; i++) {
    tx[i] = 0;
    tz[i] = 0;
    tr[i] = 0;
  }
  for (int q = 0; q < NQ; q++) {
    tx[q] = (uint8_t)(1u << q);
    tz[q + NQ] = (uint8_t)(1u << q);
  }
}

static int phase_g(int x1, int z1, int x2, int z2) {
  if (!x1 && !z1) return 0;
  if (x1 && z1) return z2 - x2;
  if (x1) return z2 * (2 * x2 - 1);
  return x2 * (1 - 2 * z2);
}

static void rowsum(int h, int i) {
  int sum = 2 * tr[h] + 2 * tr[i];
  for (int q = 0; q < NQ; q++)
    sum += phase_g((tx[i] >> q) & 1, (tz[i] >> q) & 1, (tx[h] >> q) & 1, (tz[h] >> q) & 1);
  sum = ((sum % 4) + 4) % 4;
  tr[h] = (uint8_t)(sum == 2);
  tx[h] ^= tx[i];
  tz[h] ^= tz[i];
}

/* Each gate conjugates every row; bit q of a row is the Pauli on qubit q. */
static void gate_s(int q) {
  uint8_t m = (uint8_t)(1u << q);
  for (int i = 0; i < 2 * NQ; i++) {
    tr[i] ^= (uint8_t)(((tx[i] & tz[i]) & m) != 0);
    tz[i] ^= tx[i] & m;
  }
}

static void gate_x90(int q) {
  uint8_t m = (uint8_t)(1u << q);
  for (int i = 0; i < 2 * NQ; i++) {
    tr[i] ^= (uint8_t)(((tz[i] & ~tx[i]) & m) != 0);
    tx[i] ^= tz[i] & m;
  }
}

static void gate_y90(int q) {
  uint8_t m = (uint8_t)(1u << q);
  for (int i = 0; i < 2 * NQ; i++) {
    uint8_t xb = tx[i] & m;
    uint8_t zb = tz[i] & m;
    tr[i] ^= (uint8_t)(xb && !zb);
    tx[i] = (uint8_t)((tx[i] & ~m) | zb);
    tz[i] = (uint8_t)((tz[i] & ~m) | xb);
  }
}

static void pauli(int q, int which) {
  uint8_t m = (uint8_t)(1u << q);
  for (int i = 0; i < 2 * NQ; i++) {
    int xb = (tx[i] & m) != 0;
    int zb = (tz[i] & m) != 0;
    int flip = (which == 1) ? zb : (which == 2) ? (xb ^ zb) : xb;
    tr[i] ^= (uint8_t)flip;
  }
}

static void gate_cz(int a, int b) {
  uint8_t ma = (uint8_t)(1u << a);
  uint8_t mb = (uint8_t)(1u << b);
  for (int i = 0; i < 2 * NQ; i++) {
    int xa = (tx[i] & ma) != 0;
    int xb = (tx[i] & mb) != 0;
    int za = (tz[i] & ma) != 0;
    int zb = (tz[i] & mb) != 0;
    tr[i] ^= (uint8_t)(xa & xb & (za ^ zb));
    if (xb) tz[i] ^= ma;
    if (xa) tz[i] ^= mb;
  }
}

static int measure(int q) {
  uint8_t m = (uint8_t)(1u << q);
  int p = -1;
  for (int i = NQ; i < 2 * NQ; i++)
    if (tx[i] & m) {
      p = i;
      break;
    }
  if (p >= 0) {
    for (int i = 0; i < 2 * NQ; i++)
      if (i != p && (tx[i] & m)) rowsum(i, p);
    tx[p - NQ] = tx[p];
    tz[p - NQ] = tz[p];
    tr[p - NQ] = tr[p];
    tx[p] = 0;
    tz[p] = m;
    tr[p] = (uint8_t)(rng_next() >> 63);
    return tr[p];
  }
  tx[2 * NQ] = 0;
  tz[2 * NQ] = 0;
  tr[2 * NQ] = 0;
  for (int i = 0; i < NQ; i++)
    if (tx[i] & m) rowsum(2 * NQ, i + NQ);
  return tr[2 * NQ];
}

/* DEPOLARIZING ERRORS */
static void depolarize1(int q) {
  if (rng_uniform() >= error_rate) return;
  errors_injected++;
  pauli(q, 1 + (int)(rng_next() % 3));
}

static void depolarize2(int a, int b) {
  if (rng_uniform() >= error_rate) return;
  errors_injected++;
  int which = 1 + (int)(rng_next() % 15);
  if (which & 3) pauli(a, which & 3);
  if (which >> 2) pauli(b, which >> 2);
}

/* SELF CHECK */
/* Compares the Pauli images of two gate strings on qubit 0 of a fresh tableau. */
static int images_equal(void (*first)(void), void (*second)(void)) {
  uint8_t x1[NROW], z1[NROW], r1[NROW];
  tab_clear();
  first();
  memcpy(x1, tx, sizeof tx);
  memcpy(z1, tz, sizeof tz);
  memcpy(r1, tr, sizeof tr);
  tab_clear();
  second();
  return !memcmp(x1, tx, sizeof tx) && !memcmp(z1, tz, sizeof tz) && !memcmp(r1, tr, sizeof tr);
}

static void seq_x90_x90(void) {
  gate_x90(0);
  gate_x90(0);
}
static void seq_x180(void) { pauli(0, 1); }
static void seq_y90(void) { gate_y90(0); }
static void seq_s_x90_sdg(void) {
  gate_s(0);
  gate_s(0);
  gate_s(0);
  gate_x90(0);
  gate_s(0);
}
static void seq_s4(void) {
  for (int i = 0; i < 4; i++) gate_s(0);
}
static void seq_none(void) {}
static void seq_cz_twice(void) {
  gate_x90(0);
  gate_y90(1);
  gate_cz(0, 1);
  gate_cz(1, 0);
}
static void seq_no_cz(void) {
  gate_x90(0);
  gate_y90(1);
}

int jrb_plant_selftest(void) {
  int ok = 1;
  ok &= images_equal(seq_x90_x90, seq_x180);
  ok &= images_equal(seq_s_x90_sdg, seq_y90);
  ok &= images_equal(seq_s4, seq_none);
  ok &= images_equal(seq_cz_twice, seq_no_cz);

  /* Y90 takes |0> to |+>, which Z turns into |-> */
  tab_clear();
  gate_y90(0);
  gate_s(0);
  gate_s(0);
  gate_y90(0);
  ok &= measure(0) == 0;
  tab_clear();
  gate_y90(0);
  gate_y90(0);
  ok &= measure(0) == 1;
  tab_clear();
  gate_x90(0);
  gate_x90(0);
  ok &= measure(0) == 1;

  tab_clear();
  return ok;
}

/* SETUP */
void jrb_plant_init(int seed, double rate, double amplitude, double sigma) {
  rng_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(unsigned)seed * 0xD1B54A32D192ED03ULL);
  if (rng_state == 0) rng_state = 1;
  error_rate = rate;
  tone_amp = amplitude;
  noise_sigma = sigma;
  gates_applied = 0;
  errors_injected = 0;
  for (int q = 0; q < NQ; q++) {
    readout_state[q] = 0;
    readout_on[q] = 0;
  }
  tab_clear();
}

void jrb_plant_set_rate(double rate) { error_rate = rate; }

void jrb_plant_set_tone(int q, unsigned ftw, unsigned phase) {
  tone_ftw[q & 7] = ftw;
  tone_phase[q & 7] = phase;
}

void jrb_plant_ground(void) { tab_clear(); }

long jrb_plant_gates(void) { return gates_applied; }
long jrb_plant_errors(void) { return errors_injected; }

/* AWG BEAT */
/* Applies one accepted beat and returns the MEAS outcomes in bits 7:0 and the
   measured qubits in bits 15:8. */
int jrb_plant_beat(unsigned lo, unsigned hi) {
  uint64_t data = ((uint64_t)hi << 32) | lo;
  int measured = 0;
  int outcome = 0;
  int cz_done = 0;
  for (int q = 0; q < NQ; q++) {
    unsigned slot = (unsigned)(data >> (8 * q)) & 0xff;
    unsigned op = slot & 7;
    unsigned vz = (slot >> 3) & 3;
    unsigned partner = (slot >> 5) & 7;
    for (unsigned k = 0; k < vz; k++) gate_s(q);
    switch (op) {
      case OP_X90:
        gate_x90(q);
        gates_applied++;
        depolarize1(q);
        break;
      case OP_Y90:
        gate_y90(q);
        gates_applied++;
        depolarize1(q);
        break;
      case OP_X180:
        pauli(q, 1);
        gates_applied++;
        depolarize1(q);
        break;
      case OP_CZ:
        /* The pair's second slot names the first, so apply the gate once. */
        if (!((cz_done >> q) & 1)) {
          gate_cz(q, (int)partner);
          gates_applied++;
          depolarize2(q, (int)partner);
          cz_done |= (1 << q) | (1 << partner);
        }
        break;
      case OP_MEAS:
        measured |= 1 << q;
        break;
      default:
        break;
    }
  }
  for (int q = 0; q < NQ; q++) {
    readout_on[q] = 0;
    if ((measured >> q) & 1) {
      readout_state[q] = measure(q);
      readout_on[q] = 1;
      outcome |= readout_state[q] << q;
    }
  }
  return outcome | (measured << 8);
}

/* ADC SAMPLES */
static double tone_value(int q, long sample_index, int state) {
  uint32_t ph = (uint32_t)(tone_phase[q] + (uint32_t)sample_index * tone_ftw[q]);
  double theta = 2.0 * M_PI * (double)ph / 4294967296.0;
  return tone_amp * cos(theta + state_phase[state]);
}

static int quantize(double v) {
  long s = lround(v);
  if (s > SAMPLE_MAX) s = SAMPLE_MAX;
  if (s < SAMPLE_MIN) s = SAMPLE_MIN;
  return (int)s;
}

/* Lane k of window beat n, as 12-bit two's complement. */
int jrb_plant_sample(int n, int k) {
  double v = noise_sigma * rng_gauss();
  for (int q = 0; q < NQ; q++)
    if (readout_on[q]) v += tone_value(q, 6L * n + k, readout_state[q]);
  return quantize(v) & 0xfff;
}

int jrb_plant_idle_sample(void) { return quantize(noise_sigma * rng_gauss()) & 0xfff; }

/* CALIBRATION */
/* Integrates one noise-free tone alone for each state with unit weights, as
   the demodulator does, and places the threshold halfway between the two. */
static void centroid(int q, int beats, int state, double *i_out, double *q_out) {
  double si = 0.0;
  double sq = 0.0;
  double w = 32767.0 / 32768.0;
  for (long s = 0; s < 6L * beats; s++) {
    uint32_t ph = (uint32_t)(tone_phase[q] + (uint32_t)s * tone_ftw[q]);
    double theta = 2.0 * M_PI * (double)ph / 4294967296.0;
    double x = tone_value(q, s, state);
    si += x * cos(theta);
    sq -= x * sin(theta);
  }
  *i_out = 32768.0 * w * si / 65536.0;
  *q_out = 32768.0 * w * sq / 65536.0;
}

void jrb_plant_calibrate(int q, int beats, int *coef, int *thresh) {
  double i0, q0, i1, q1;
  centroid(q, beats, 0, &i0, &q0);
  centroid(q, beats, 1, &i1, &q1);
  double di = i1 - i0;
  double dq = q1 - q0;
  double span = fabs(di) > fabs(dq) ? fabs(di) : fabs(dq);
  double scale = span > 0.0 ? 16000.0 / span : 0.0;
  long ci = lround(di * scale);
  long cq = lround(dq * scale);
  double mid = ci * 0.5 * (i0 + i1) + cq * 0.5 * (q0 + q1);
  *coef = (int)(((unsigned)(cq & 0xffff) << 16) | (unsigned)(ci & 0xffff));
  *thresh = (int)lround(mid / 512.0);
}

/* Discriminator margin in noise standard deviations, for the log. */
double jrb_plant_margin(int q, int beats) {
  double i0, q0, i1, q1;
  centroid(q, beats, 0, &i0, &q0);
  centroid(q, beats, 1, &i1, &q1);
  double dist = hypot(i1 - i0, q1 - q0);
  double noise = 32768.0 * noise_sigma * sqrt(3.0 * beats) / 65536.0;
  return noise > 0.0 ? 0.5 * dist / noise : 1e9;
}

/* EXTRA ERROR ON THE INTERLEAVED GATE */
/* One more depolarizing error, on a qubit or on a pair, for an op that the
   testbench marks as part of the interleaved gate. */
static long extra_injected;

void jrb_plant_extra1(int q, double rate) {
  if (rng_uniform() >= rate) return;
  extra_injected++;
  pauli(q & 7, 1 + (int)(rng_next() % 3));
}

void jrb_plant_extra2(int a, int b, double rate) {
  if (rng_uniform() >= rate) return;
  extra_injected++;
  int which = 1 + (int)(rng_next() % 15);
  if (which & 3) pauli(a & 7, which & 3);
  if (which >> 2) pauli(b & 7, which >> 2);
}

long jrb_plant_extra_errors(void) { return extra_injected; }

#ifdef __cplusplus
}
#endif
