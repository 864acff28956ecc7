/* Attention reference for the datapath testbench, in double precision */

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define HEAD_DIM 128
#define MAX_ROWS 64
#define MAX_JOBS 16
#define ULP_LIMIT 2.0
#define BF16_QNAN 0x7fc0u

typedef struct {
  int prefix;
  int nodes;
  int grp;
  int rows;
  uint64_t ancestors[MAX_ROWS];
  uint16_t q[MAX_ROWS][HEAD_DIM];
  uint16_t (*k)[HEAD_DIM];
  uint16_t (*v)[HEAD_DIM];
  double out[MAX_ROWS][HEAD_DIM];
} job_t;

static job_t jobs[MAX_JOBS];
static int num_jobs;
static uint64_t rng_state;
static double scale;
static long checked;
static long within;
static double worst_ulps;
static long nan_checked;

static uint64_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static double uniform(void) { return (double)(next_random() >> 11) / 9007199254740992.0; }

/* Box-Muller normal sample */
static double normal(void) {
  double u = uniform();
  double w = uniform();
  if (u < 1e-300) u = 1e-300;
  return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * w);
}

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

/* Round to BF16, nearest even, through FP32 */
static uint16_t to_bf16(double value) {
  uint32_t bits = float_to_bits((float)value);
  uint32_t rounding = 0x7fffu + ((bits >> 16) & 1u);
  return (uint16_t)((bits + rounding) >> 16);
}

static double bf16_value(uint16_t bits) { return (double)bits_to_float((uint32_t)bits << 16); }

/* BF16 ulp at the binade of an exact value, the subnormal spacing below 2^-126 */
static double bf16_ulp(double exact) {
  double magnitude = fabs(exact);
  int exponent;
  if (magnitude < ldexp(1.0, -126)) return ldexp(1.0, -126 - 7);
  frexp(magnitude, &exponent);
  return ldexp(1.0, exponent - 1 - 7);
}

void dp_init(int seed, unsigned int scale_bits) {
  int j;
  for (j = 0; j < num_jobs; j++) {
    free(jobs[j].k);
    free(jobs[j].v);
  }
  memset(jobs, 0, sizeof jobs);
  num_jobs = 0;
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(unsigned)seed * 0x2545f4914f6cdd1dull);
  if (rng_state == 0) rng_state = 1;
  scale = (double)bits_to_float(scale_bits);
  checked = 0;
  within = 0;
  worst_ulps = 0.0;
  nan_checked = 0;
}

/* Masked attention of every row, as the specification defines it */
static void compute(job_t *job) {
  int tokens = job->prefix + job->nodes;
  double *score = (double *)malloc(sizeof(double) * (size_t)tokens);
  int r, t, d;
  for (r = 0; r < job->rows; r++) {
    int node = r / job->grp;
    double top = -INFINITY;
    double sum = 0.0;
    for (t = 0; t < tokens; t++) {
      int visible = t < job->prefix || ((job->ancestors[node] >> (t - job->prefix)) & 1u);
      double dot = 0.0;
      if (!visible) {
        score[t] = -INFINITY;
        continue;
      }
      for (d = 0; d < HEAD_DIM; d++) dot += bf16_value(job->q[r][d]) * bf16_value(job->k[t][d]);
      score[t] = dot * scale;
      if (score[t] > top) top = score[t];
    }
    for (d = 0; d < HEAD_DIM; d++) job->out[r][d] = 0.0;
    for (t = 0; t < tokens; t++) {
      double p;
      if (score[t] == -INFINITY) continue;
      p = exp(score[t] - top);
      sum += p;
      for (d = 0; d < HEAD_DIM; d++) job->out[r][d] += p * bf16_value(job->v[t][d]);
    }
    for (d = 0; d < HEAD_DIM; d++) job->out[r][d] /= sum;
  }
  free(score);
}

/* New job with random Q, K, V and a random tree; returns its number. A poisoned job has NaN in
   every K and V element of its last node, a leaf that only its own rows see. */
int dp_job_new(int prefix, int nodes, int grp, int poison) {
  job_t *job = &jobs[num_jobs];
  int tokens = prefix + nodes;
  int n, r, t, d;
  job->prefix = prefix;
  job->nodes = nodes;
  job->grp = grp;
  job->rows = nodes * grp;
  job->k = (uint16_t(*)[HEAD_DIM])malloc(sizeof(*job->k) * (size_t)tokens);
  job->v = (uint16_t(*)[HEAD_DIM])malloc(sizeof(*job->v) * (size_t)tokens);
  for (n = 0; n < nodes; n++) {
    int parent = n == 0 ? -1 : (int)(next_random() % (uint64_t)n);
    job->ancestors[n] = (1ull << n) | (parent < 0 ? 0 : job->ancestors[parent]);
  }
  for (r = 0; r < job->rows; r++)
    for (d = 0; d < HEAD_DIM; d++) job->q[r][d] = to_bf16(normal());
  for (t = 0; t < tokens; t++) {
    for (d = 0; d < HEAD_DIM; d++) {
      job->k[t][d] = to_bf16(normal());
      job->v[t][d] = to_bf16(normal());
    }
  }
  if (poison) {
    for (d = 0; d < HEAD_DIM; d++) {
      job->k[tokens - 1][d] = BF16_QNAN;
      job->v[tokens - 1][d] = BF16_QNAN;
    }
  }
  compute(job);
  return num_jobs++;
}

int dp_job_rows(int id) { return jobs[id].rows; }

/* Two dimensions of a Q row, lower dimension in the low half */
unsigned int dp_q_bits(int id, int row, int chunk) {
  return (unsigned int)jobs[id].q[row][2 * chunk] |
         ((unsigned int)jobs[id].q[row][2 * chunk + 1] << 16);
}

/* Ancestor mask of a row's node, node m in bit m */
unsigned long long dp_mask_bits(int id, int row) {
  return (unsigned long long)jobs[id].ancestors[row / jobs[id].grp];
}

/* Two dimensions of token t's K or V row, prefix tokens first, then the tree nodes */
unsigned int dp_kv_bits(int id, int token, int is_v, int chunk) {
  uint16_t(*rows)[HEAD_DIM] = is_v ? jobs[id].v : jobs[id].k;
  return (unsigned int)rows[token][2 * chunk] | ((unsigned int)rows[token][2 * chunk + 1] << 16);
}

/* Score one output element; returns 1 when it lies within two BF16 ulps. A NaN result of a
   poisoned row must be NaN and does not count in the share. */
int dp_check(int id, int row, int dim, int bits) {
  double exact = jobs[id].out[row][dim];
  double got = bf16_value((uint16_t)bits);
  if (isnan(exact)) {
    nan_checked++;
    return isnan(got);
  }
  double ulps = isnan(got) ? INFINITY : fabs(got - exact) / bf16_ulp(exact);
  int ok = ulps <= ULP_LIMIT;
  checked++;
  within += ok;
  if (ulps > worst_ulps) worst_ulps = ulps;
  return ok;
}

double dp_expected(int id, int row, int dim) { return jobs[id].out[row][dim]; }

long long dp_checked(void) { return checked; }

long long dp_within(void) { return within; }

double dp_worst_ulps(void) { return worst_ulps; }

long long dp_nan_checked(void) { return nan_checked; }

#ifdef __cplusplus
}
#endif
