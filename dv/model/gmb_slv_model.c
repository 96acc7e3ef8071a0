/* Eigen-solver reference model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_slv_model.h"

#define FP_QUIET_NAN 0x7FC00000u
#define FP_EXP_MASK 0x7F800000u
#define FP_SIGN_MASK 0x80000000u
#define LOOP_LENGTH_MAX 640
#define LOOP_RMS 3000.0
#define SAMPLE_MAX 32767
#define ACC_WIDTH 48

/* Arithmetic */

/* Values are carried in doubles. On the binary32 path each operation is done
   in double and rounded once more to 24 bits. Double has more than 2p + 2
   bits for p = 24, so this second rounding gives the correctly rounded
   binary32 result for +, -, x, / and sqrt. The rounding keeps an unbounded
   exponent and then gives what gradual underflow followed by the flush
   gives. */
typedef struct {
  int single;
} arith_t;

static double round24(double x) {
  uint64_t bits;
  uint64_t sign;
  double magnitude;

  if (isnan(x)) return NAN;
  if (x == 0.0 || isinf(x)) return x;

  memcpy(&bits, &x, sizeof bits);
  sign = bits & 0x8000000000000000ull;
  bits &= ~0x8000000000000000ull;
  bits += 0x0FFFFFFFull + ((bits >> 29) & 1);
  bits &= ~0x1FFFFFFFull;
  memcpy(&magnitude, &bits, sizeof magnitude);

  /* Gradual underflow rounds [2^-126 - 2^-150, 2^-126) up to 2^-126 on the
     subnormal grid, where the 24-bit rounding above stays below it. */
  if (magnitude < 0x1p-126) magnitude = fabs(x) >= 0x1p-126 - 0x1p-150 ? 0x1p-126 : 0.0;
  if (magnitude >= 0x1p128) magnitude = INFINITY;
  return sign ? -magnitude : magnitude;
}

static double flush_in(double x) {
  if (x != 0.0 && fabs(x) < 0x1p-126) return copysign(0.0, x);
  return x;
}

static double finish(const arith_t *arith, double x) {
  return arith->single ? round24(x) : x;
}

static double op_add(const arith_t *arith, double a, double b) {
  if (arith->single) return round24(flush_in(a) + flush_in(b));
  return a + b;
}

static double op_sub(const arith_t *arith, double a, double b) {
  if (arith->single) return round24(flush_in(a) - flush_in(b));
  return a - b;
}

static double op_mul(const arith_t *arith, double a, double b) {
  if (arith->single) return round24(flush_in(a) * flush_in(b));
  return a * b;
}

static double op_div(const arith_t *arith, double a, double b) {
  if (arith->single) return round24(flush_in(a) / flush_in(b));
  return a / b;
}

static double op_sqrt(const arith_t *arith, double a) {
  if (arith->single) return round24(sqrt(flush_in(a)));
  return sqrt(a);
}

static double op_scale(const arith_t *arith, double x, int k) {
  double scaled;

  if (arith->single) x = flush_in(x);
  if (x == 0.0 || !isfinite(x)) return x;
  scaled = ldexp(x, k);
  if (arith->single) {
    if (fabs(scaled) < 0x1p-126) return copysign(0.0, x);
    if (fabs(scaled) >= 0x1p128) return copysign(INFINITY, x);
  }
  return scaled;
}

static double op_from_word(const arith_t *arith, long long word, int exponent) {
  return op_scale(arith, finish(arith, (double)word), -exponent);
}

static double dot(const arith_t *arith, const double *a, int a_stride, const double *b,
                  int b_stride, int n) {
  double lane[4] = {0.0, 0.0, 0.0, 0.0};
  int k;

  for (k = 0; k < n; k++) {
    lane[k & 3] = op_add(arith, lane[k & 3], op_mul(arith, a[k * a_stride], b[k * b_stride]));
  }
  return op_add(arith, op_add(arith, lane[0], lane[1]), op_add(arith, lane[2], lane[3]));
}

/* Bit patterns */

uint32_t gmb_slv_fp_bits(double value) {
  float narrow;
  uint32_t bits;

  if (isnan(value)) return FP_QUIET_NAN;
  narrow = (float)value;
  memcpy(&bits, &narrow, sizeof bits);
  if ((bits & FP_EXP_MASK) == 0) bits &= FP_SIGN_MASK;
  return bits;
}

static const arith_t single_arith = {1};
static const arith_t double_arith = {0};

/* Factorization and solves, matrices row-major n x n */

static int chol(const arith_t *arith, const double *a, int n, double delta, int pivot_exp,
                double *g, double *r) {
  int i;
  int j;

  for (j = 0; j < n; j++) {
    const double *g_row_j = &g[j * n];
    double diagonal = op_add(arith, a[j * n + j], delta);
    double pivot = op_sub(arith, diagonal, dot(arith, g_row_j, 1, g_row_j, 1, j));

    if (!(isfinite(pivot) && pivot > 0.0 && pivot >= op_scale(arith, diagonal, -pivot_exp))) {
      return 0;
    }
    g[j * n + j] = op_sqrt(arith, pivot);
    r[j] = op_div(arith, 1.0, g[j * n + j]);

    for (i = j + 1; i < n; i++) {
      double partial = dot(arith, &g[i * n], 1, g_row_j, 1, j);
      g[i * n + j] = op_mul(arith, op_sub(arith, a[i * n + j], partial), r[j]);
    }
  }
  return 1;
}

static void forward(const arith_t *arith, const double *g, const double *r, const double *b,
                    int n, double *y) {
  int i;

  for (i = 0; i < n; i++) {
    y[i] = op_mul(arith, op_sub(arith, b[i], dot(arith, &g[i * n], 1, y, 1, i)), r[i]);
  }
}

static void backward(const arith_t *arith, const double *g, const double *r, const double *y,
                     int n, double *v) {
  double t[GMB_SLV_WINDOW_MAX];
  int i;
  int k;

  memcpy(t, y, (size_t)n * sizeof t[0]);
  for (k = n - 1; k >= 0; k--) {
    v[k] = op_mul(arith, t[k], r[k]);
    for (i = 0; i < k; i++) t[i] = op_sub(arith, t[i], op_mul(arith, g[k * n + i], v[k]));
  }
}

/* Job */

typedef struct {
  int taps;
  int window;
  double ryy[GMB_SLV_TAPS_MAX];
  double rxx[GMB_SLV_WINDOW_MAX];
  double cross[GMB_SLV_COR_CROSS_LAGS];
  double ryy_matrix[GMB_SLV_TAPS_MAX * GMB_SLV_TAPS_MAX];
  double g[GMB_SLV_TAPS_MAX * GMB_SLV_TAPS_MAX];
  double r[GMB_SLV_TAPS_MAX];
  double z[GMB_SLV_TAPS_MAX * GMB_SLV_WINDOW_MAX];
  double rd[GMB_SLV_WINDOW_MAX * GMB_SLV_WINDOW_MAX];
  double h[GMB_SLV_WINDOW_MAX * GMB_SLV_WINDOW_MAX];
  double q[GMB_SLV_WINDOW_MAX];
} work_t;

static const double ones[GMB_SLV_WINDOW_MAX] = {
    1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0,
    1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0,
    1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0,
    1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0,
    1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0,
    1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0,
    1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0,
    1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0};

static void form_z(const arith_t *arith, work_t *work, int delay_index) {
  int taps = work->taps;
  int window = work->window;
  int i;
  int j;

  for (i = 0; i < taps; i++) {
    for (j = 0; j < window; j++) {
      double lag = work->cross[delay_index + j - i + taps - 1];
      double partial = dot(arith, &work->g[i * taps], 1, &work->z[j], window, i);
      work->z[i * window + j] = op_mul(arith, op_sub(arith, lag, partial), work->r[i]);
    }
  }
}

static void form_r_delta(const arith_t *arith, work_t *work) {
  int window = work->window;
  int i;
  int j;

  for (i = 0; i < window; i++) {
    for (j = 0; j <= i; j++) {
      double partial = dot(arith, &work->z[i], window, &work->z[j], window, work->taps);
      work->rd[i * window + j] = op_sub(arith, work->rxx[i - j], partial);
    }
  }
}

/* u = Z b, one running sum per row */
static void z_times_b(const arith_t *arith, const work_t *work, const double *b, double *u) {
  int i;
  int j;

  for (i = 0; i < work->taps; i++) {
    u[i] = 0.0;
    for (j = 0; j < work->window; j++) {
      u[i] = op_add(arith, u[i], op_mul(arith, work->z[i * work->window + j], b[j]));
    }
  }
}

typedef struct {
  int attempt;
  double mean_diag;
  double shift;
  double mse;
  double residual;
  double b[GMB_SLV_WINDOW_MAX];
} delay_result_t;

/* Returns 1 if the delay passed */
static int run_delay(const arith_t *arith, const gmb_slv_job *job, work_t *work, int delay_index,
                     delay_result_t *result) {
  int window = job->window;
  double b_prev[GMB_SLV_WINDOW_MAX];
  double y[GMB_SLV_WINDOW_MAX];
  double v[GMB_SLV_WINDOW_MAX];
  double e[GMB_SLV_WINDOW_MAX];
  double u[GMB_SLV_TAPS_MAX];
  double *b = result->b;
  double diag[GMB_SLV_WINDOW_MAX];
  double mean_diag;
  double shift = 0.0;
  double rn = 0.0;
  double xq;
  double zq;
  double mse;
  double tau;
  int attempt;
  int passed = 0;
  int iteration;
  int j;
  int m;

  form_z(arith, work, delay_index);
  form_r_delta(arith, work);

  /* Shift from the mean diagonal */
  for (j = 0; j < window; j++) diag[j] = work->rd[j * window + j];
  mean_diag = op_div(arith, dot(arith, diag, 1, ones, 1, window), (double)window);
  if (!isfinite(mean_diag) || mean_diag <= 0.0) return 0;

  for (attempt = 0; attempt < GMB_SLV_SHIFT_ATTEMPTS; attempt++) {
    shift = op_scale(arith, mean_diag, GMB_SLV_SHIFT_STEP_EXP * attempt - job->shift_exp);
    if (attempt > 0) form_r_delta(arith, work);
    if (chol(arith, work->rd, window, shift, job->pivot_exp, work->h, work->q)) {
      passed = 1;
      break;
    }
  }
  if (!passed) return 0;
  result->attempt = attempt;
  result->mean_diag = mean_diag;
  result->shift = shift;

  /* Inverse iteration */
  for (j = 0; j < window; j++) b[j] = (128.0 + j) / 128.0;
  for (iteration = 0; iteration < job->iterations; iteration++) {
    double norm_sq;

    forward(arith, work->h, work->q, b, window, y);
    backward(arith, work->h, work->q, y, window, v);
    norm_sq = dot(arith, v, 1, v, 1, window);
    if (!isfinite(norm_sq) || norm_sq <= 0.0) return 0;
    rn = op_div(arith, 1.0, op_sqrt(arith, norm_sq));
    memcpy(b_prev, b, (size_t)window * sizeof b[0]);
    for (j = 0; j < window; j++) b[j] = op_mul(arith, v[j], rn);
  }

  /* MSE without R_delta */
  for (m = 0; m < window; m++) {
    double lag_sum = dot(arith, b, 1, &b[m], 1, window - m);
    e[m] = m == 0 ? lag_sum : op_mul(arith, 2.0, lag_sum);
  }
  xq = dot(arith, work->rxx, 1, e, 1, window);
  z_times_b(arith, work, b, u);
  zq = dot(arith, u, 1, u, 1, job->taps);
  mse = op_sub(arith, xq, zq);
  if (!isfinite(mse)) return 0;
  result->mse = mse;

  /* Residual */
  tau = op_add(arith, shift, mse);
  for (j = 0; j < window; j++) {
    e[j] = op_sub(arith, op_mul(arith, b_prev[j], rn), op_mul(arith, tau, b[j]));
  }
  result->residual = op_div(arith, op_sqrt(arith, dot(arith, e, 1, e, 1, window)), mean_diag);
  return 1;
}

int gmb_slv_job_valid(const gmb_slv_job *job) {
  return job->taps >= GMB_SLV_TAPS_MIN && job->taps <= GMB_SLV_TAPS_MAX && job->window >= 1 &&
         job->window <= GMB_SLV_WINDOW_MAX && job->delays >= 1 &&
         job->delays <= GMB_SLV_DELAYS_MAX && job->iterations >= 1 &&
         job->iterations <= GMB_SLV_ITERATIONS_MAX;
}

int gmb_slv_outcome_size(void) { return (int)sizeof(gmb_slv_outcome); }

static int compute_taps(const arith_t *arith, const gmb_slv_job *job, work_t *work,
                        gmb_slv_outcome *outcome) {
  double u[GMB_SLV_TAPS_MAX];
  double largest = 0.0;
  int exponent;
  int i;

  form_z(arith, work, outcome->delay_index);
  z_times_b(arith, work, outcome->b, u);
  backward(arith, work->g, work->r, u, job->taps, outcome->w);

  for (i = 0; i < job->taps; i++) {
    if (!isfinite(outcome->w[i])) return 0;
    if (fabs(outcome->w[i]) > largest) largest = fabs(outcome->w[i]);
  }
  if (largest == 0.0) return 0;

  frexp(largest, &exponent);
  outcome->tap_scale = 16 - (exponent - 1);
  for (i = 0; i < job->taps; i++) {
    double tap = nearbyint(ldexp(outcome->w[i], outcome->tap_scale));
    if (tap > GMB_SLV_TAP_MAX) tap = GMB_SLV_TAP_MAX;
    if (tap < GMB_SLV_TAP_MIN) tap = GMB_SLV_TAP_MIN;
    outcome->taps[i] = (int)tap;
  }
  return 1;
}

static void clear_result_fields(gmb_slv_outcome *outcome) {
  outcome->delay = 0;
  outcome->delay_index = 0;
  outcome->tap_scale = 0;
  outcome->mse = 0.0;
  outcome->residual = 0.0;
  memset(outcome->taps, 0, sizeof outcome->taps);
}

int gmb_slv_solve(const gmb_slv_job *job, const long long *words, int precision,
                  gmb_slv_outcome *outcome) {
  const arith_t *arith = precision == GMB_SLV_DOUBLE ? &double_arith : &single_arith;
  int taps = job->taps;
  int best = -1;
  int i;
  int j;
  int t;
  work_t *work;
  delay_result_t *delay_result;

  memset(outcome, 0, sizeof *outcome);
  for (t = 0; t < GMB_SLV_DELAYS_MAX; t++) outcome->delay_attempts[t] = -1;
  if (!gmb_slv_job_valid(job)) {
    outcome->status = GMB_SLV_REFUSED;
    return outcome->status;
  }

  work = calloc(1, sizeof *work);
  delay_result = calloc(1, sizeof *delay_result);
  if (!work || !delay_result) abort();
  work->taps = taps;
  work->window = job->window;

  /* Conversion */
  for (i = 0; i < taps; i++) {
    work->ryy[i] = op_from_word(arith, words[GMB_SLV_COR_RYY_BASE + i], job->cor_exp);
  }
  for (i = 0; i < job->window; i++) {
    work->rxx[i] = op_from_word(arith, words[GMB_SLV_COR_RXX_BASE + i], job->rxx_exp);
  }
  for (i = 0; i < taps + job->window + job->delays - 2; i++) {
    work->cross[i] = op_from_word(arith, words[GMB_SLV_COR_CROSS_BASE + i], job->cor_exp);
  }

  /* Conditioning test, then the loaded factor */
  for (i = 0; i < taps; i++) {
    for (j = 0; j < taps; j++) work->ryy_matrix[i * taps + j] = work->ryy[abs(i - j)];
  }
  if (!chol(arith, work->ryy_matrix, taps, 0.0, job->pivot_exp, work->g, work->r) ||
      !chol(arith, work->ryy_matrix, taps, op_scale(arith, work->ryy[0], -job->load_exp),
            job->pivot_exp, work->g, work->r)) {
    outcome->status = GMB_SLV_COND;
    goto done;
  }

  /* Candidate delays */
  for (t = 0; t < job->delays; t++) {
    memset(delay_result, 0, sizeof *delay_result);
    if (!run_delay(arith, job, work, t, delay_result)) {
      outcome->failed |= 1u << t;
      continue;
    }
    outcome->delay_attempts[t] = delay_result->attempt;
    if (delay_result->attempt > 0) outcome->retried |= 1u << t;
    outcome->delay_mse[t] = delay_result->mse;
    outcome->delay_residual[t] = delay_result->residual;
    outcome->delay_mean_diag[t] = delay_result->mean_diag;
    outcome->delay_shift[t] = delay_result->shift;
    memcpy(outcome->delay_b[t], delay_result->b, sizeof delay_result->b);

    if (best < 0 || delay_result->mse < outcome->mse) {
      best = t;
      outcome->mse = delay_result->mse;
      outcome->residual = delay_result->residual;
      memcpy(outcome->b, delay_result->b, sizeof delay_result->b);
    }
  }

  if (best < 0) {
    outcome->status = GMB_SLV_ALL_FAILED;
    goto done;
  }
  outcome->delay_index = best;
  outcome->delay = (job->delay0 + best) & 0x3FF;
  outcome->status = compute_taps(arith, job, work, outcome) ? GMB_SLV_OK : GMB_SLV_COND;

done:
  if (outcome->status != GMB_SLV_OK) clear_result_fields(outcome);
  if (outcome->status == GMB_SLV_COND) outcome->failed = 0;
  free(delay_result);
  free(work);
  return outcome->status;
}

/* Synthesized training line */

static uint64_t next_random(uint64_t *state) {
  uint64_t z;

  *state += 0x9E3779B97F4A7C15ull;
  z = *state;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double uniform(uint64_t *state) { return (double)(next_random(state) >> 11) * 0x1p-53; }

static double between(uint64_t *state, double low, double high) {
  return low + (high - low) * uniform(state);
}

static int below(uint64_t *state, int count) { return (int)(uniform(state) * count); }

static double gaussian(uint64_t *state) {
  double radius = sqrt(-2.0 * log(1.0 - uniform(state)));
  return radius * cos(2.0 * M_PI * uniform(state));
}

static int to_sample(double value) {
  double rounded = nearbyint(value);
  if (rounded > SAMPLE_MAX) return SAMPLE_MAX;
  if (rounded < -SAMPLE_MAX - 1) return -SAMPLE_MAX - 1;
  return (int)rounded;
}

/* Impulse response with a bulk delay. A tail loop has a short onset and a
   few decaying modes that a TEQ can cancel. A short loop is an FIR that
   fits the window with one to three samples to spare, so the smallest
   eigenvalues of R_delta lie close together. Returns the length. */
static int make_response(uint64_t *state, int kind, int window, double *h,
                         int *bulk_delay) {
  int length = 0;
  int onset;
  int modes;
  int n;
  int k;
  double energy = 0.0;

  memset(h, 0, LOOP_LENGTH_MAX * sizeof h[0]);
  *bulk_delay = 2 + below(state, 10);

  if (kind == GMB_SLV_LOOP_SHORT) {
    int span = window - 1 - below(state, 3);
    double decay = between(state, 0.75, 0.97);
    if (span < 1) span = 1;
    for (n = 0; n < span; n++) {
      h[*bulk_delay + n] = pow(decay, n) * (n == 0 ? 0.5 : gaussian(state));
    }
    length = *bulk_delay + span;
  } else {
    double radius[6];
    double angle[6];
    double amplitude[6];
    double phase[6];
    double slowest = 0.0;

    onset = 2 + below(state, 4);
    for (n = 0; n < onset; n++) h[*bulk_delay + n] = sin(M_PI * (n + 1) / (onset + 1));
    modes = 2 + below(state, 4);
    for (k = 0; k < modes; k++) {
      radius[k] = between(state, 0.80, 0.97);
      angle[k] = between(state, 0.05, 0.9) * M_PI;
      amplitude[k] = between(state, 0.05, 0.6) * (uniform(state) < 0.5 ? -1.0 : 1.0);
      phase[k] = between(state, 0.0, 2.0 * M_PI);
      if (radius[k] > slowest) slowest = radius[k];
    }
    length = *bulk_delay + onset + (int)ceil(log(1e-5) / log(slowest));
    if (length > LOOP_LENGTH_MAX) length = LOOP_LENGTH_MAX;
    for (n = *bulk_delay + onset / 2; n < length; n++) {
      int age = n - *bulk_delay - onset / 2;
      for (k = 0; k < modes; k++) {
        h[n] += amplitude[k] * pow(radius[k], age) * cos(angle[k] * age + phase[k]);
      }
    }
  }

  for (n = 0; n < length; n++) energy += h[n] * h[n];
  for (n = 0; n < length; n++) h[n] /= sqrt(energy);
  return length;
}

static long long accumulate(long long sum, long long product, int shift, int *saturated) {
  const long long high = (1ll << (ACC_WIDTH - 1)) - 1;
  const long long low = -(1ll << (ACC_WIDTH - 1));

  sum += product >> shift;
  if (sum > high) {
    (*saturated)++;
    return high;
  }
  if (sum < low) {
    (*saturated)++;
    return low;
  }
  return sum;
}

/* The correlator's sums as we read them: ryy and c over 2^K whole periods
   with CE = 0, rxx over one period of the reference, every product shifted
   right arithmetically before it is added, and the reference indexed by the
   position in the period, so x(n - tau) wraps within the period. */
int gmb_slv_loop_words(int seed, int kind, int taps, int window, int delays, int log2n,
                       int avg_exp, int product_shift, double snr_db, int *delay0,
                       long long *words) {
  int period = 1 << log2n;
  int periods = 1 << avg_exp;
  int total = period * (periods + 1);
  int *reference = malloc((size_t)period * sizeof(int));
  int *received = malloc((size_t)total * sizeof(int));
  double *clean = malloc((size_t)period * sizeof(double));
  double h[LOOP_LENGTH_MAX];
  uint64_t state = 0x5EED000000000000ull ^ ((uint64_t)(unsigned)seed << 8) ^ (uint64_t)kind;
  int saturated = 0;
  int bulk_delay = 0;
  int length = 0;
  int lags;
  int n;
  int m;
  int k;

  if (!reference || !received || !clean) abort();
  memset(words, 0, GMB_SLV_COR_WORDS * sizeof words[0]);

  /* Training symbol: every tone but DC and Nyquist at one power, QPSK phases */
  {
    double *cosine = malloc((size_t)period * sizeof(double));
    double *sine = malloc((size_t)period * sizeof(double));
    double amplitude = LOOP_RMS * sqrt(2.0 / (period / 2 - 1));
    if (!cosine || !sine) abort();
    for (n = 0; n < period; n++) {
      cosine[n] = cos(2.0 * M_PI * n / period);
      sine[n] = sin(2.0 * M_PI * n / period);
      clean[n] = 0.0;
    }
    for (k = 1; k < period / 2; k++) {
      double phase = M_PI / 4.0 + M_PI / 2.0 * below(&state, 4);
      double c_phase = cos(phase);
      double s_phase = sin(phase);
      for (n = 0; n < period; n++) {
        int step = (int)(((long long)k * n) % period);
        clean[n] += cosine[step] * c_phase - sine[step] * s_phase;
      }
    }
    for (n = 0; n < period; n++) reference[n] = to_sample(amplitude * clean[n]);
    free(sine);
    free(cosine);
  }

  /* Received line, first period as warm-up */
  if (kind == GMB_SLV_LOOP_SILENT || kind == GMB_SLV_LOOP_DC) {
    int level = kind == GMB_SLV_LOOP_DC ? 1000 + below(&state, 8000) : 0;
    for (n = 0; n < total; n++) received[n] = level;
    bulk_delay = 4;
  } else {
    double power = 0.0;
    double gain;
    double noise;

    length = make_response(&state, kind, window, h, &bulk_delay);
    for (n = 0; n < period; n++) {
      clean[n] = 0.0;
      for (k = 0; k < length; k++) clean[n] += h[k] * reference[((n - k) % period + period) % period];
      power += clean[n] * clean[n];
    }
    gain = LOOP_RMS / sqrt(power / period);
    noise = LOOP_RMS * pow(10.0, -snr_db / 20.0);
    for (n = 0; n < total; n++) {
      received[n] = to_sample(gain * clean[n % period] + noise * gaussian(&state));
    }
  }

  /* First candidate: the bulk delay plus a quarter of the taps, centred */
  *delay0 = bulk_delay + taps / 4 - delays / 2;
  if (*delay0 < 0) *delay0 = 0;

  /* Correlations */
  for (m = 0; m < GMB_SLV_TAPS_MAX; m++) {
    long long sum = 0;
    for (n = period; n < total; n++) {
      sum = accumulate(sum, (long long)received[n] * received[n - m], product_shift, &saturated);
    }
    words[GMB_SLV_COR_RYY_BASE + m] = sum;
  }
  for (m = 0; m < GMB_SLV_WINDOW_MAX; m++) {
    long long sum = 0;
    for (n = 0; n < period; n++) {
      int lagged = reference[((n - m) % period + period) % period];
      sum = accumulate(sum, (long long)reference[n] * lagged, product_shift, &saturated);
    }
    words[GMB_SLV_COR_RXX_BASE + m] = sum;
  }
  lags = taps + window + delays - 2;
  for (m = 0; m < lags; m++) {
    int tau = *delay0 - (taps - 1) + m;
    long long sum = 0;
    for (n = period; n < total; n++) {
      int lagged = reference[((n - tau) % period + period) % period];
      sum = accumulate(sum, (long long)received[n] * lagged, product_shift, &saturated);
    }
    words[GMB_SLV_COR_CROSS_BASE + m] = sum;
  }

  free(clean);
  free(received);
  free(reference);
  return saturated;
}

/* Testbench calls */

static gmb_slv_job make_job(int taps, int window, int delays, int delay0, int cor_exp,
                            int rxx_exp, int load_exp, int shift_exp, int pivot_exp,
                            int iterations) {
  gmb_slv_job job;

  job.taps = taps;
  job.window = window;
  job.delays = delays;
  job.delay0 = delay0;
  job.cor_exp = cor_exp;
  job.rxx_exp = rxx_exp;
  job.load_exp = load_exp;
  job.shift_exp = shift_exp;
  job.pivot_exp = pivot_exp;
  job.iterations = iterations;
  return job;
}

int gmb_slv_dpi_solve(int taps, int window, int delays, int delay0, int cor_exp, int rxx_exp,
                      int load_exp, int shift_exp, int pivot_exp, int iterations,
                      const long long *words, int *result, int *tap_values) {
  gmb_slv_job job = make_job(taps, window, delays, delay0, cor_exp, rxx_exp, load_exp,
                             shift_exp, pivot_exp, iterations);
  gmb_slv_outcome *outcome = malloc(sizeof *outcome);
  int status;
  int i;

  if (!outcome) abort();
  status = gmb_slv_solve(&job, words, GMB_SLV_BINARY32, outcome);
  result[0] = outcome->status;
  result[1] = outcome->delay;
  result[2] = outcome->delay_index;
  result[3] = (int)gmb_slv_fp_bits(outcome->mse);
  result[4] = (int)outcome->failed;
  result[5] = (int)gmb_slv_fp_bits(outcome->residual);
  result[6] = outcome->tap_scale;
  result[7] = (int)outcome->retried;
  for (i = 0; i < GMB_SLV_TAPS_MAX; i++) tap_values[i] = outcome->taps[i];
  free(outcome);
  return status;
}

int gmb_slv_dpi_loop(int seed, int kind, int taps, int window, int delays, int log2n,
                     int avg_exp, int product_shift, int snr_db, int *delay0, long long *words) {
  return gmb_slv_loop_words(seed, kind, taps, window, delays, log2n, avg_exp, product_shift,
                            (double)snr_db, delay0, words);
}

int gmb_slv_dpi_loop_real(int seed, int kind, int taps, int window, int delays, int log2n,
                          int avg_exp, int product_shift, double snr_db, int *delay0,
                          long long *words) {
  return gmb_slv_loop_words(seed, kind, taps, window, delays, log2n, avg_exp, product_shift,
                            snr_db, delay0, words);
}
