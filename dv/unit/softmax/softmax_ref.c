/* Online softmax recurrence in double precision, for the softmax testbench */

#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CONTEXTS 4
#define ROWS 64
#define TOKENS 4

typedef struct {
  double m;
  double l;
  int seen;
} stat_t;

static stat_t state[CONTEXTS][ROWS];
static uint64_t rng_state;

static uint64_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static double uniform(void) { return (double)(next_random() >> 11) / 9007199254740992.0; }

static float bits_to_float(uint32_t bits) {
  float f;
  memcpy(&f, &bits, sizeof f);
  return f;
}

static uint32_t float_to_bits(float f) {
  uint32_t bits;
  memcpy(&bits, &f, sizeof bits);
  return bits;
}

/* The hardware flushes results below the normal range to zero */
static double flush(double value) { return fabs(value) < ldexp(1.0, -126) ? 0.0 : value; }

void sm_init(int seed) {
  int c, r;
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(unsigned)seed * 0x2545f4914f6cdd1dull);
  if (rng_state == 0) rng_state = 1;
  for (c = 0; c < CONTEXTS; c++) {
    for (r = 0; r < ROWS; r++) {
      state[c][r].m = -INFINITY;
      state[c][r].l = 0.0;
      state[c][r].seen = 0;
    }
  }
}

/* A score in the log2 domain: mostly near zero, sometimes far above or far below */
unsigned int sm_score(void) {
  double pick = uniform();
  double value;
  if (pick < 0.8) {
    value = (uniform() - 0.5) * 24.0;
  } else if (pick < 0.9) {
    value = 20.0 + uniform() * 40.0;
  } else {
    value = -100.0 - uniform() * 100.0;
  }
  return float_to_bits((float)value);
}

/* One row of one group, or of a finalize pass; returns the expected outputs */
void sm_row(int ctx, int row, int first, int fin, int visible, unsigned int s0, unsigned int s1,
            unsigned int s2, unsigned int s3, double *alpha, double *p0, double *p1, double *p2,
            double *p3, int *acc_read) {
  stat_t *st = &state[ctx][row];
  unsigned int bits[TOKENS];
  double *prob[TOKENS];
  double m_new;
  double sum = 0.0;
  int j;
  bits[0] = s0;
  bits[1] = s1;
  bits[2] = s2;
  bits[3] = s3;
  prob[0] = p0;
  prob[1] = p1;
  prob[2] = p2;
  prob[3] = p3;
  if (first && !fin) {
    st->m = -INFINITY;
    st->l = 0.0;
    st->seen = 0;
  }
  *acc_read = st->seen;
  if (fin) {
    *alpha = st->seen ? 1.0 / st->l : 0.0;
    for (j = 0; j < TOKENS; j++) *prob[j] = 0.0;
    return;
  }
  m_new = st->m;
  for (j = 0; j < TOKENS; j++) {
    double s = (double)bits_to_float(bits[j]);
    if (((visible >> j) & 1) && s > m_new) m_new = s;
  }
  *alpha = st->seen ? flush(exp2(st->m - m_new)) : 0.0;
  for (j = 0; j < TOKENS; j++) {
    double s = (double)bits_to_float(bits[j]);
    *prob[j] = ((visible >> j) & 1) ? flush(exp2(s - m_new)) : 0.0;
    sum += *prob[j];
  }
  st->l = st->l * *alpha + sum;
  st->m = m_new;
  st->seen = st->seen || (visible != 0);
}

/* Relative distance with a floor at the smallest normal number; returns 1 when within bound */
int sm_close(double expected, unsigned int got_bits, double bound) {
  double got = (double)bits_to_float(got_bits);
  if (isnan(got)) return 0;
  if (isinf(expected) || isinf(got)) return expected == got;
  return fabs(got - expected) <= bound * fmax(fabs(expected), ldexp(1.0, -126));
}

void sm_stat(int ctx, int row, double *m, double *l, int *seen) {
  *m = state[ctx][row].m;
  *l = state[ctx][row].l;
  *seen = state[ctx][row].seen;
}

/* Statistics written by the scheduler, as a fill does */
void sm_set_stat(int ctx, int row, unsigned int m_bits, unsigned int l_bits, int seen) {
  state[ctx][row].m = (double)bits_to_float(m_bits);
  state[ctx][row].l = (double)bits_to_float(l_bits);
  state[ctx][row].seen = seen;
}

double sm_value(unsigned int bits) { return (double)bits_to_float(bits); }

#ifdef __cplusplus
}
#endif
