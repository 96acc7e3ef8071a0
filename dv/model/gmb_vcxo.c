/* VCXO pulling each line's AFE sample clock */

#include <math.h>

#include "gmb_model_int.h"

#define CLOCK_HZ 388.608e6
#define TONE_SPACING_HZ 4312.5
#define PPM_PER_LSB 0.01

static double offset_ppm[GMB_M_LINES_MAX];
static int word[GMB_M_LINES_MAX];

void gmb_vcxo_config(int line, double ppm) {
  if (line < 0 || line >= GMB_M_LINES_MAX) return;
  offset_ppm[line] = ppm;
  word[line] = 0;
}

void gmb_vcxo_word(int line, int value) {
  if (line < 0 || line >= GMB_M_LINES_MAX) return;
  word[line] = gmb_sext((uint32_t)value, 16);
}

double gmb_vcxo_ppm(int line) {
  if (line < 0 || line >= GMB_M_LINES_MAX) return 0.0;
  return offset_ppm[line] + PPM_PER_LSB * word[line];
}

int gmb_vcxo_period_q16(int line, int log2n_max, int samples_per_beat) {
  double ppm;
  double sample_rate;
  double period;

  if (line < 0 || line >= GMB_M_LINES_MAX || log2n_max < GMB_M_LOG2N_MIN ||
      log2n_max > GMB_M_LOG2N_MAX || samples_per_beat < 1) {
    printf("gmb_model: ERROR VCXO period line %d log2 N_max %d\n", line, log2n_max);
    gmb_m.errors++;
    return 11 << 16;
  }
  ppm = offset_ppm[line] + PPM_PER_LSB * word[line];
  sample_rate = TONE_SPACING_HZ * (double)(1 << log2n_max) * (1.0 + 1e-6 * ppm);
  period = samples_per_beat * CLOCK_HZ / sample_rate;
  return (int)lround(period * 65536.0);
}
