#include <stdio.h>
#include <stdlib.h>

#include "jrb_model.h"

/* CANDIDATE RULES */
#define RB1_LIMIT 24
#define RB2_LIMIT 11520
#define INDICES 4
#define ANY (-1)
#define REJECTED (-2)

static unsigned int candidate(int mode2q, unsigned int word, int position)
{
  return mode2q ? (word >> (14 * position)) & 0x3fffu : (word >> (5 * position)) & 0x1fu;
}

/* CASES */
typedef struct {
  const char *name;
  int mode2q;
  int groups;
  int pattern[4];            /* candidates of the first word */
  int found;
  int group;
  unsigned int seed_lo;
  unsigned int word;
  int index[INDICES];
} boundary_case_t;

static boundary_case_t cases[] = {
  {.name = "rb1_reject_first", .mode2q = 0, .groups = 8, .pattern = {24, 23, ANY, ANY}},
  {.name = "rb1_last_position", .mode2q = 0, .groups = 8, .pattern = {REJECTED, REJECTED, 24, 23}},
  {.name = "rb2_reject_first", .mode2q = 1, .groups = 4, .pattern = {11520, 11519}},
  {.name = "rb2_reject_last", .mode2q = 1, .groups = 4, .pattern = {11519, 11520}},
};

#define CASES ((int)(sizeof cases / sizeof cases[0]))
#define SEED_HI 0u

static int matches(const boundary_case_t *c, unsigned int word)
{
  unsigned int limit = c->mode2q ? RB2_LIMIT : RB1_LIMIT;
  int positions = c->mode2q ? 2 : 4;

  for (int position = 0; position < positions; position++) {
    int want = c->pattern[position];
    unsigned int have = candidate(c->mode2q, word, position);
    if (want == REJECTED && have < limit)
      return 0;
    if (want >= 0 && have != (unsigned int)want)
      return 0;
  }
  return 1;
}

/* First accepted candidate of a word, -1 if it has none. */
static int first_accepted(int mode2q, unsigned int word)
{
  unsigned int limit = mode2q ? RB2_LIMIT : RB1_LIMIT;
  int positions = mode2q ? 2 : 4;

  for (int position = 0; position < positions; position++)
    if (candidate(mode2q, word, position) < limit)
      return (int)candidate(mode2q, word, position);
  return -1;
}

/* MODEL CROSS-CHECK */
static int record(boundary_case_t *c, unsigned int seed_lo, int group, unsigned int word,
                  const unsigned int state[4])
{
  void *lane = jrb_lane_new(c->mode2q, state[0], state[1], state[2], state[3]);
  int words = 0;

  for (int i = 0; i < INDICES; i++) {
    c->index[i] = jrb_lane_next(lane);
    if (i == 0)
      words = jrb_lane_words(lane);
  }
  jrb_lane_free(lane);

  if (c->index[0] != first_accepted(c->mode2q, word) || words != 1) {
    fprintf(stderr, "%s: seed 0x%08x group %d word 0x%08x: model gives first index %d after %d words, "
            "the candidate rule %d after 1\n", c->name, seed_lo, group, word, c->index[0], words,
            first_accepted(c->mode2q, word));
    return 1;
  }
  c->found = 1;
  c->group = group;
  c->seed_lo = seed_lo;
  c->word = word;
  return 0;
}

/* SEARCH */
int main(int argc, char **argv)
{
  const char *path;
  char temporary[4096];
  FILE *out;
  int pending = CASES;
  unsigned long long seed;

  if (argc != 2) {
    fprintf(stderr, "usage: %s OUTPUT\n", argv[0]);
    return 2;
  }
  path = argv[1];

  for (seed = 0; seed <= 0xffffffffull && pending > 0; seed++) {
    int groups = 0;

    for (int k = 0; k < CASES; k++)
      if (!cases[k].found && cases[k].groups > groups)
        groups = cases[k].groups;

    for (int group = 0; group < groups; group++) {
      unsigned int state[4];
      unsigned int step[4];
      unsigned int word;

      jrb_block_state((unsigned int)seed, SEED_HI, group, 0, 0, &state[0], &state[1], &state[2], &state[3]);
      for (int i = 0; i < 4; i++)
        step[i] = state[i];
      word = jrb_xoshiro_next(&step[0], &step[1], &step[2], &step[3]);

      for (int k = 0; k < CASES; k++) {
        boundary_case_t *c = &cases[k];
        if (c->found || group >= c->groups || !matches(c, word))
          continue;
        if (record(c, (unsigned int)seed, group, word, state))
          return 1;
        pending--;
      }
    }
  }

  if (pending > 0) {
    for (int k = 0; k < CASES; k++)
      if (!cases[k].found)
        fprintf(stderr, "%s: no seed found\n", cases[k].name);
    return 1;
  }

  /* Write a temporary file and rename it, so a failed run never leaves a partial list. */
  snprintf(temporary, sizeof temporary, "%s.tmp", path);
  out = fopen(temporary, "w");
  if (out == NULL) {
    perror(temporary);
    return 1;
  }
  fprintf(out, "# Written by find_boundary.c in this folder (make rejection-boundary); do not edit.\n");
  fprintf(out, "# Block: sequence 0, length index 0. Candidates of the first word as in the specification.\n");
  fprintf(out, "# name mode2q group seed_hi seed_lo first_word index0 index1 index2 index3\n");
  for (int k = 0; k < CASES; k++) {
    const boundary_case_t *c = &cases[k];
    fprintf(out, "%s %d %d %08x %08x %08x", c->name, c->mode2q, c->group, SEED_HI, c->seed_lo, c->word);
    for (int i = 0; i < INDICES; i++)
      fprintf(out, " %d", c->index[i]);
    fprintf(out, "\n");
  }
  if (fclose(out) != 0 || rename(temporary, path) != 0) {
    perror(path);
    return 1;
  }
  return 0;
}
