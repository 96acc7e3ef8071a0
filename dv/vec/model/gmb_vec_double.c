/* Gambrel-VX double-precision adaptation path */

#include <string.h>

#include "gmb_vec_model_int.h"

#define COEF_HIGH (2.0 - 1.0 / VEC_Q14)
#define DIAG_LIMIT 2147483647.0

static double coef_re[2][GMB_VEC_TONES_MAX][GMB_VEC_LINES][GMB_VEC_LINES];
static double coef_im[2][GMB_VEC_TONES_MAX][GMB_VEC_LINES][GMB_VEC_LINES];
static double diag_re[GMB_VEC_LINES][GMB_VEC_TONES_MAX];
static double diag_im[GMB_VEC_LINES][GMB_VEC_TONES_MAX];

static double clamp(double value, double low, double high) {
  return value > high ? high : (value < low ? low : value);
}

void gmb_vec_recip_double(double d_re, double d_im, double *r_re, double *r_im) {
  double power = d_re * d_re + d_im * d_im;
  if (power == 0.0) {
    *r_re = 0.0;
    *r_im = 0.0;
    return;
  }
  *r_re = d_re / power;
  *r_im = -d_im / power;
}

void vec_d_reset_all(void) {
  memset(coef_re, 0, sizeof coef_re);
  memset(coef_im, 0, sizeof coef_im);
  memset(diag_re, 0, sizeof diag_re);
  memset(diag_im, 0, sizeof diag_im);
}

void vec_d_clear(int dir, int all, int lines) {
  int tone;
  int row_line;
  int column;
  for (tone = 0; tone < GMB_VEC_TONES_MAX; tone++) {
    for (row_line = 0; row_line < GMB_VEC_LINES; row_line++) {
      for (column = 0; column < GMB_VEC_LINES; column++) {
        if (all || ((lines >> row_line) & 1) || ((lines >> column) & 1)) {
          coef_re[dir][tone][row_line][column] = 0.0;
          coef_im[dir][tone][row_line][column] = 0.0;
        }
      }
      if (dir == GMB_VEC_DIR_US && (all || ((lines >> row_line) & 1))) {
        diag_re[row_line][tone] = 0.0;
        diag_im[row_line][tone] = 0.0;
      }
    }
  }
}

void vec_d_set_coef(int dir, int tone, int row_line, int column_line, double re, double im) {
  coef_re[dir & 1][tone & 0xFFF][row_line & 3][column_line & 3] = re;
  coef_im[dir & 1][tone & 0xFFF][row_line & 3][column_line & 3] = im;
}

void vec_d_set_diag(int line, int tone, double re, double im) {
  diag_re[line & 3][tone & 0xFFF] = re;
  diag_im[line & 3][tone & 0xFFF] = im;
}

void gmb_vec_d_coef(int dir, int tone, int row_line, int column_line, double *re, double *im) {
  if ((row_line & 3) == (column_line & 3)) {
    *re = 1.0;
    *im = 0.0;
    return;
  }
  *re = coef_re[dir & 1][tone & 0xFFF][row_line & 3][column_line & 3];
  *im = coef_im[dir & 1][tone & 0xFFF][row_line & 3][column_line & 3];
}

void gmb_vec_d_diag(int line, int tone, double *d_re, double *d_im) {
  *d_re = diag_re[line & 3][tone & 0xFFF];
  *d_im = diag_im[line & 3][tone & 0xFFF];
}

/* One upstream update tone: C with R = 1/D before this tone's D update, then D */
void vec_d_us_tone(int tone, int tone_end, int vec_mask, int adapt_mask, const int *step,
                   const int *dstep, const double *e_re, const double *e_im, const int *x_re,
                   const int *x_im) {
  double r_re[GMB_VEC_LINES];
  double r_im[GMB_VEC_LINES];
  int line;
  int column;
  int target;

  for (line = 0; line < GMB_VEC_LINES; line++)
    gmb_vec_recip_double(diag_re[line][tone], diag_im[line][tone], &r_re[line], &r_im[line]);

  for (line = 0; line < GMB_VEC_LINES; line++) {
    if (!((adapt_mask & vec_mask) >> line & 1)) continue;
    for (column = 0; column < GMB_VEC_LINES; column++) {
      double g_re;
      double g_im;
      double scale;
      double delta_re;
      double delta_im;
      if (column == line || !((vec_mask >> column) & 1)) continue;
      if (r_re[column] == 0.0 && r_im[column] == 0.0) continue;
      g_re = e_re[line] * x_re[column] + e_im[line] * x_im[column];
      g_im = e_im[line] * x_re[column] - e_re[line] * x_im[column];
      scale = 1.0 / (double)(1 << (step[line] + 1));
      delta_re = (g_re * r_re[column] - g_im * r_im[column]) * scale;
      delta_im = (g_re * r_im[column] + g_im * r_re[column]) * scale;
      for (target = tone; target <= tone_end; target++) {
        coef_re[0][target][line][column] =
            clamp(coef_re[0][target][line][column] - delta_re, -2.0, COEF_HIGH);
        coef_im[0][target][line][column] =
            clamp(coef_im[0][target][line][column] - delta_im, -2.0, COEF_HIGH);
      }
    }
  }

  for (line = 0; line < GMB_VEC_LINES; line++) {
    double g_re;
    double g_im;
    double scale;
    if (!((vec_mask >> line) & 1)) continue;
    g_re = e_re[line] * x_re[line] + e_im[line] * x_im[line];
    g_im = e_im[line] * x_re[line] - e_re[line] * x_im[line];
    scale = 1.0 / (double)(1 << (dstep[line] + 1));
    for (target = tone; target <= tone_end; target++) {
      diag_re[line][target] = clamp(diag_re[line][target] + g_re * scale, -DIAG_LIMIT - 1.0,
                                    DIAG_LIMIT);
      diag_im[line][target] = clamp(diag_im[line][target] + g_im * scale, -DIAG_LIMIT - 1.0,
                                    DIAG_LIMIT);
    }
  }
}

/* One downstream report sample on row line */
void vec_d_ds_tone(int tone, int tone_end, int row_line, int vec_mask, int step, int scale,
                   double e_re, double e_im, const int *x_re, const int *x_im) {
  double factor = 1.0 / (double)((long long)1 << (scale + 1 + step));
  int column;
  int target;
  for (column = 0; column < GMB_VEC_LINES; column++) {
    double g_re;
    double g_im;
    if (column == row_line || !((vec_mask >> column) & 1)) continue;
    g_re = e_re * x_re[column] + e_im * x_im[column];
    g_im = e_im * x_re[column] - e_re * x_im[column];
    for (target = tone; target <= tone_end; target++) {
      coef_re[1][target][row_line][column] =
          clamp(coef_re[1][target][row_line][column] - g_re * factor, -2.0, COEF_HIGH);
      coef_im[1][target][row_line][column] =
          clamp(coef_im[1][target][row_line][column] - g_im * factor, -2.0, COEF_HIGH);
    }
  }
}
