/* Attention reference for the datapath testbench, in double precision */

#include <float.h>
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
#define BF16_POS_INF 0x7f80u
#define LOG2E_FP32 0x3fb8aa3bu

/* Kinds of job, as dp_job_new takes them */
enum {
  JOB_NORMAL = 0,
  JOB_NAN_LEAF = 1,
  JOB_HUGE_QK = 2,
  JOB_HUGE_V = 3,
  JOB_INF_Q = 4
};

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
  int unspecified[MAX_ROWS];
} job_t;

static job_t jobs[MAX_JOBS];
static int num_jobs;
static uint64_t rng_state;
static double scale;
static long checked;
static long within;
static double worst_ulps;
static long nan_checked;
static long unspecified_skipped;
static long saturated_scores;
static long infinite_outputs;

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
  unspecified_skipped = 0;
  saturated_scores = 0;
  infinite_outputs = 0;
}

/* SOFTMAX_SCALE for the jobs made from now on */
void dp_set_scale(unsigned int scale_bits) { scale = (double)bits_to_float(scale_bits); }

/* An FP32 sum or product of finite operands as the QK array forms it: rounded to nearest even,
   flushed to zero below the normal range, and saturated to the largest finite value on
   overflow. Sets *saturated when it saturates. */
static float fp32_saturating(double exact, int *saturated) {
  float rounded = (float)exact;
  if (isinf(rounded)) {
    *saturated = 1;
    return copysignf(FLT_MAX, rounded);
  }
  if (fabsf(rounded) < FLT_MIN) return copysignf(0.0f, rounded);
  return rounded;
}

/* Sum of products over dimensions [low, low + count), in the adder tree's pairing */
static float tree_sum(const float *products, int low, int count, int *saturated) {
  if (count == 1) return products[low];
  return fp32_saturating((double)tree_sum(products, low, count / 2, saturated) +
                             (double)tree_sum(products, low + count / 2, count / 2, saturated),
                         saturated);
}

/* Score of a query row and a token in the log2 domain. The dot product is taken in double
   precision unless a product or a partial sum of the adder tree leaves the FP32 range. Then the
   saturating FP32 tree and scaling of the specification give it, rounded as the engine rounds,
   because scores that tie at a saturated value in FP32 must tie here too. The scaled score
   saturates as well. */
static double score_log2(const uint16_t *q, const uint16_t *k) {
  float products[HEAD_DIM];
  int saturated = 0;
  double dot = 0.0;
  double scaled;
  float tree;
  float factor = (float)(scale * (double)bits_to_float(LOG2E_FP32));
  int d;
  for (d = 0; d < HEAD_DIM; d++) {
    double product = bf16_value(q[d]) * bf16_value(k[d]);
    products[d] = fp32_saturating(product, &saturated);
    dot += product;
  }
  tree = tree_sum(products, 0, HEAD_DIM, &saturated);
  if (saturated) {
    saturated_scores++;
    return (double)fp32_saturating((double)tree * (double)factor, &saturated);
  }
  scaled = dot * (double)factor;
  if (fabs(scaled) > (double)FLT_MAX) {
    saturated_scores++;
    return copysign((double)FLT_MAX, scaled);
  }
  return dot * scale * 1.4426950408889634;
}

/* Masked attention of every row, as the specification defines it. Scores are in the log2
   domain. The sum of P times V becomes an infinity once it leaves the FP32 range, as the FP32
   accumulator does; with probabilities taken against the row's final maximum this is exact when
   every visible score of the row is equal, which is how the jobs that reach it are built. */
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
      if (!visible) {
        score[t] = -INFINITY;
        continue;
      }
      score[t] = score_log2(job->q[r], job->k[t]);
      if (score[t] > top) top = score[t];
    }
    for (d = 0; d < HEAD_DIM; d++) job->out[r][d] = 0.0;
    for (t = 0; t < tokens; t++) {
      double p;
      if (score[t] == -INFINITY) continue;
      p = exp2(score[t] - top);
      sum += p;
      for (d = 0; d < HEAD_DIM; d++) {
        job->out[r][d] += p * bf16_value(job->v[t][d]);
        if (fabs(job->out[r][d]) > (double)FLT_MAX) job->out[r][d] *= INFINITY;
      }
    }
    for (d = 0; d < HEAD_DIM; d++) job->out[r][d] /= sum;
  }
  free(score);
}

static uint16_t huge_bf16(void) { return (next_random() & 1u) ? 0xf180u : 0x7180u; }

/* New job with random Q, K, V and a random tree; returns its number. The kind adds extreme values:
   NaN in every K and V element of the last node, a leaf that only its own rows see
   (JOB_NAN_LEAF); elements of +-2^100 in a quarter of Q and K, whose products and sums leave the
   FP32 range (JOB_HUGE_QK); Q of zero and V of +-2^127 in half of the dimensions, so that every
   score is equal and those sums of P times V overflow (JOB_HUGE_V); BF16 infinity in one element
   of the first Q row, whose output is unspecified (JOB_INF_Q). */
int dp_job_new(int prefix, int nodes, int grp, int kind) {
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
  if (kind == JOB_NAN_LEAF) {
    for (d = 0; d < HEAD_DIM; d++) {
      job->k[tokens - 1][d] = BF16_QNAN;
      job->v[tokens - 1][d] = BF16_QNAN;
    }
  }
  if (kind == JOB_HUGE_QK) {
    for (r = 0; r < job->rows; r++)
      for (d = 0; d < HEAD_DIM; d++)
        if (next_random() % 4u == 0) job->q[r][d] = huge_bf16();
    for (t = 0; t < tokens; t++)
      for (d = 0; d < HEAD_DIM; d++)
        if (next_random() % 4u == 0) job->k[t][d] = huge_bf16();
  }
  if (kind == JOB_HUGE_V) {
    for (r = 0; r < job->rows; r++)
      for (d = 0; d < HEAD_DIM; d++) job->q[r][d] = 0;
    for (t = 0; t < tokens; t++)
      for (d = 0; d < HEAD_DIM / 2; d++) job->v[t][d] = d < HEAD_DIM / 4 ? 0x7f00u : 0xff00u;
  }
  if (kind == JOB_INF_Q) {
    job->q[0][5] = BF16_POS_INF;
    job->unspecified[0] = 1;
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
  if (jobs[id].unspecified[row]) {
    unspecified_skipped++;
    return 1;
  }
  if (isnan(exact)) {
    nan_checked++;
    return isnan(got);
  }
  if (isinf(bf16_value(to_bf16(exact)))) {
    int ok = got == exact || (isinf(got) && signbit(got) == signbit(exact));
    infinite_outputs++;
    checked++;
    within += ok;
    return ok;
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

long long dp_unspecified_skipped(void) { return unspecified_skipped; }

long long dp_saturated_scores(void) { return saturated_scores; }

long long dp_infinite_outputs(void) { return infinite_outputs; }

#ifdef __cplusplus
}
#endif
