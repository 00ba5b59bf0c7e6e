#include <stdlib.h>

#include "jrb_model_int.h"

static uint32_t rotl(uint32_t x, int k)
{
  return (x << k) | (x >> (32 - k));
}

/* BLOCK SEEDING */

void jrb_block_state(unsigned int seed_lo, unsigned int seed_hi, int group, int len_idx, int seq_idx,
                     unsigned int *s0, unsigned int *s1, unsigned int *s2, unsigned int *s3)
{
  uint32_t a = seed_lo, b = seed_hi;
  uint32_t c = 0x61707865u ^ (uint32_t)((group & 7) << 12 | (len_idx & 15) << 8 | (seq_idx & 255));
  uint32_t d = 0x3320646eu;

  for (int i = 0; i < 8; i++) {
    a += b; d ^= a; d = rotl(d, 16);
    c += d; b ^= c; b = rotl(b, 12);
    a += b; d ^= a; d = rotl(d, 8);
    c += d; b ^= c; b = rotl(b, 7);
  }
  if ((a | b | c | d) == 0)
    a = 1;
  *s0 = a;
  *s1 = b;
  *s2 = c;
  *s3 = d;
}

/* XOSHIRO128** */

unsigned int jrb_xoshiro_next(unsigned int *s0, unsigned int *s1, unsigned int *s2, unsigned int *s3)
{
  uint32_t result = rotl(*s1 * 5u, 7) * 9u;
  uint32_t t = *s1 << 9;

  *s2 ^= *s0;
  *s3 ^= *s1;
  *s1 ^= *s2;
  *s0 ^= *s3;
  *s2 ^= t;
  *s3 = rotl(*s3, 11);
  return result;
}

/* LANES */

typedef struct {
  int mode2q;
  unsigned int s[4];
  int queue[4];  /* accepted candidates of the current word */
  int head;
  int count;
  int words;
} lane_t;

void *jrb_lane_new(int mode2q, unsigned int s0, unsigned int s1, unsigned int s2, unsigned int s3)
{
  lane_t *lane = (lane_t *)calloc(1, sizeof *lane);
  lane->mode2q = mode2q;
  lane->s[0] = s0;
  lane->s[1] = s1;
  lane->s[2] = s2;
  lane->s[3] = s3;
  return lane;
}

int jrb_lane_next(void *handle)
{
  lane_t *lane = (lane_t *)handle;

  while (lane->head == lane->count) {
    uint32_t w = jrb_xoshiro_next(&lane->s[0], &lane->s[1], &lane->s[2], &lane->s[3]);
    lane->words++;
    lane->head = lane->count = 0;
    if (lane->mode2q) {
      for (int i = 0; i < 2; i++) {
        int cand = (int)((w >> (14 * i)) & 0x3fff);
        if (cand < 11520)
          lane->queue[lane->count++] = cand;
      }
    } else {
      for (int i = 0; i < 4; i++) {
        int cand = (int)((w >> (5 * i)) & 31);
        if (cand < 24)
          lane->queue[lane->count++] = cand;
      }
    }
  }
  return lane->queue[lane->head++];
}

int jrb_lane_words(void *handle)
{
  return ((lane_t *)handle)->words;
}

void jrb_lane_free(void *handle)
{
  free(handle);
}

/* RECOVERY */

int jrb_recovery(int mode2q, int ilv_en, int ilv_idx, int length, unsigned int seed_lo, unsigned int seed_hi,
                 int group, int len_idx, int seq_idx)
{
  unsigned int s[4];
  jrb_block_state(seed_lo, seed_hi, group, len_idx, seq_idx, &s[0], &s[1], &s[2], &s[3]);
  void *lane = jrb_lane_new(mode2q, s[0], s[1], s[2], s[3]);
  int product = 0;

  for (int i = 0; i < length; i++) {
    int c = jrb_lane_next(lane);
    int f = c;
    if (ilv_en)
      f = mode2q ? jrb_c2_mul(ilv_idx, c) : jrb_c1_mul(ilv_idx, c);
    product = mode2q ? jrb_c2_mul(f, product) : jrb_c1_mul(f, product);
  }
  jrb_lane_free(lane);
  return mode2q ? jrb_c2_inv(product) : jrb_c1_inv(product);
}
