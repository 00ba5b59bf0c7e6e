#include <math.h>
#include <stdlib.h>

#include "jrb_model_int.h"

static int sign_extend(long long value, int bits)
{
  long long m = 1LL << (bits - 1);
  value &= (1LL << bits) - 1;
  return (int)((value ^ m) - m);
}

/* DEMODULATION */

typedef struct {
  uint32_t ftw;
  uint32_t phase;
  uint32_t beat;
  double i;
  double q;
  int over;
} dm_t;

void *jrb_dm_new(unsigned int ftw, unsigned int phase)
{
  dm_t *dm = (dm_t *)calloc(1, sizeof *dm);
  dm->ftw = ftw;
  dm->phase = phase;
  return dm;
}

void jrb_dm_beat(void *handle, int valid, int x0, int x1, int x2, int x3, int x4, int x5, int wi, int wq)
{
  dm_t *dm = (dm_t *)handle;
  const double two_pi = 6.283185307179586476925286766559;
  int x[6] = {x0, x1, x2, x3, x4, x5};
  double mix_re = 0.0, mix_im = 0.0;

  /* a missing beat integrates as six zero samples, but the phase still advances */
  if (valid) {
    for (int k = 0; k < 6; k++) {
      uint32_t lane_phase = dm->phase + (6u * dm->beat + (uint32_t)k) * dm->ftw;
      double theta = two_pi * (double)lane_phase / 4294967296.0;
      double sample = sign_extend(x[k], 12);
      mix_re += sample * cos(theta);
      mix_im -= sample * sin(theta);
    }
  }

  double w_re = sign_extend(wi, 16), w_im = sign_extend(wq, 16);
  dm->i += w_re * mix_re - w_im * mix_im;
  dm->q += w_re * mix_im + w_im * mix_re;

  const double limit = 549755813888.0; /* 2^39 */
  if (dm->i >= limit || dm->i < -limit || dm->q >= limit || dm->q < -limit)
    dm->over = 1;
  dm->beat++;
}

double jrb_dm_i(void *handle)
{
  return ((dm_t *)handle)->i;
}

double jrb_dm_q(void *handle)
{
  return ((dm_t *)handle)->q;
}

int jrb_dm_over(void *handle)
{
  return ((dm_t *)handle)->over;
}

double jrb_dm_full_scale(void)
{
  return 3.0 * 2047.0 * 1000.0 * 32767.0;
}

void jrb_dm_free(void *handle)
{
  free(handle);
}

/* DISCRIMINATOR */

int jrb_disc(long long i, long long q, int ci, int cq, int thresh)
{
  long long i40 = (long long)((unsigned long long)i << 24) >> 24;
  long long q40 = (long long)((unsigned long long)q << 24) >> 24;
  long long i24 = i40 >> 16, q24 = q40 >> 16;
  long long lhs = (long long)sign_extend(ci, 16) * i24 + (long long)sign_extend(cq, 16) * q24;
  long long rhs = (long long)thresh * 512;
  return lhs >= rhs;
}
