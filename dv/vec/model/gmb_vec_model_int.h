/* Gambrel-VX model internals shared by its C files */

#ifndef GMB_VEC_MODEL_INT_H
#define GMB_VEC_MODEL_INT_H

#include <stdint.h>

#include "gmb_vec_model.h"

#define VEC_ROWS (GMB_VEC_TONES_MAX * GMB_VEC_LINES)
#define VEC_Q14 16384.0

/* Term t of row i holds line t for t < i, else t + 1 */
static inline int vec_term_line(int row_line, int term) { return term < row_line ? term : term + 1; }
static inline int vec_line_term(int row_line, int column) {
  return column < row_line ? column : column - 1;
}

static inline int64_t vec_sat(int64_t value, int width) {
  int64_t high = ((int64_t)1 << (width - 1)) - 1;
  int64_t low = -((int64_t)1 << (width - 1));
  return value > high ? high : (value < low ? low : value);
}

/* Arithmetic right shift with round half up, shift >= 1 */
static inline int64_t vec_round_shift(int64_t value, int shift) {
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

/* Double path, driven by the fixed-point model and by the binder's loop */
void vec_d_reset_all(void);
void vec_d_clear(int dir, int all, int lines);
void vec_d_set_coef(int dir, int tone, int row_line, int column_line, double re, double im);
void vec_d_set_diag(int line, int tone, double re, double im);
void vec_d_us_tone(int tone, int tone_end, int vec_mask, int adapt_mask, const int *step,
                   const int *dstep, const double *e_re, const double *e_im, const int *x_re,
                   const int *x_im);
void vec_d_ds_tone(int tone, int tone_end, int row_line, int vec_mask, int step, int scale,
                   double e_re, double e_im, const int *x_re, const int *x_im);

#endif
