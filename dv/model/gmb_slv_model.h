/* Eigen-solver reference model: bit-exact binary32 path, double path and training correlations */

#ifndef GMB_SLV_MODEL_H
#define GMB_SLV_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GMB_SLV_TAPS_MIN 8
#define GMB_SLV_TAPS_MAX 32
#define GMB_SLV_WINDOW_MAX 128
#define GMB_SLV_DELAYS_MAX 32
#define GMB_SLV_ITERATIONS_MAX 63
#define GMB_SLV_SHIFT_ATTEMPTS 4
#define GMB_SLV_SHIFT_STEP_EXP 4
#define GMB_SLV_TAP_MAX 131071
#define GMB_SLV_TAP_MIN (-131072)

/* Correlation memory of one line, 48-bit signed words */
#define GMB_SLV_COR_RYY_BASE 0
#define GMB_SLV_COR_RXX_BASE 32
#define GMB_SLV_COR_CROSS_BASE 160
#define GMB_SLV_COR_CROSS_LAGS 190
#define GMB_SLV_COR_WORDS (GMB_SLV_COR_CROSS_BASE + GMB_SLV_COR_CROSS_LAGS)

enum gmb_slv_status {
  GMB_SLV_OK = 0,
  GMB_SLV_COND = 1,
  GMB_SLV_ALL_FAILED = 2,
  GMB_SLV_ABORTED = 3,
  GMB_SLV_REFUSED = -1
};

enum gmb_slv_precision { GMB_SLV_BINARY32 = 0, GMB_SLV_DOUBLE = 1 };

typedef struct {
  int taps;
  int window;
  int delays;
  int delay0;
  int cor_exp;
  int rxx_exp;
  int load_exp;
  int shift_exp;
  int pivot_exp;
  int iterations;
} gmb_slv_job;

/* Outcome of one job. On the binary32 path every double holds a binary32
   value exactly. The per-delay arrays are filled for delays that did not
   fail; delay_attempts is the shift attempt that passed, or -1. */
typedef struct {
  int status;
  int delay;
  int delay_index;
  int tap_scale;
  uint32_t failed;
  uint32_t retried;
  int taps[GMB_SLV_TAPS_MAX];
  double mse;
  double residual;
  double w[GMB_SLV_TAPS_MAX];
  double b[GMB_SLV_WINDOW_MAX];
  int delay_attempts[GMB_SLV_DELAYS_MAX];
  double delay_mse[GMB_SLV_DELAYS_MAX];
  double delay_residual[GMB_SLV_DELAYS_MAX];
  double delay_mean_diag[GMB_SLV_DELAYS_MAX];
  double delay_shift[GMB_SLV_DELAYS_MAX];
  double delay_b[GMB_SLV_DELAYS_MAX][GMB_SLV_WINDOW_MAX];
} gmb_slv_outcome;

/* binary32 bit pattern of a value of the binary32 path, NaN made quiet */
uint32_t gmb_slv_fp_bits(double value);

/* A job on one line's correlation words. Returns the status, or
   GMB_SLV_REFUSED for parameters out of range. */
int gmb_slv_solve(const gmb_slv_job *job, const long long *words, int precision,
                  gmb_slv_outcome *outcome);
int gmb_slv_job_valid(const gmb_slv_job *job);
int gmb_slv_outcome_size(void);

/* Training correlations of a synthesized loop */
enum gmb_slv_loop_kind {
  GMB_SLV_LOOP_TAIL = 0,
  GMB_SLV_LOOP_SHORT = 1,
  GMB_SLV_LOOP_SILENT = 2,
  GMB_SLV_LOOP_DC = 3
};

/* Fills the words for a job of the given size and returns the number of
   accumulators that saturated. The first candidate delay is chosen from the
   loop's bulk delay and returned in *delay0. */
int gmb_slv_loop_words(int seed, int kind, int taps, int window, int delays, int log2n,
                       int avg_exp, int product_shift, double snr_db, int *delay0,
                       long long *words);

/* Calls for the testbench. The result array holds status, delay,
   delay_index, mse bits, failed, residual bits, tap_scale and retried. */
#define GMB_SLV_RESULT_FIELDS 8
int gmb_slv_dpi_solve(int taps, int window, int delays, int delay0, int cor_exp, int rxx_exp,
                      int load_exp, int shift_exp, int pivot_exp, int iterations,
                      const long long *words, int *result, int *tap_values);
int gmb_slv_dpi_loop(int seed, int kind, int taps, int window, int delays, int log2n,
                     int avg_exp, int product_shift, int snr_db, int *delay0, long long *words);
int gmb_slv_dpi_loop_real(int seed, int kind, int taps, int window, int delays, int log2n,
                          int avg_exp, int product_shift, double snr_db, int *delay0,
                          long long *words);

#ifdef __cplusplus
}
#endif

#endif
