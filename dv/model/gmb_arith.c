/* Bit-exact arithmetic of the TEQ, the FEQ data path and the slicer */

#include <math.h>
#include <stdlib.h>

#include "gmb_model_int.h"

#define GMB_ROTOR_STEPS 4096
#define GMB_ROTOR_ONE 65536.0

int64_t gmb_rs(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

int64_t gmb_sat(int64_t value, int width) {
  int64_t high = ((int64_t)1 << (width - 1)) - 1;
  int64_t low = -((int64_t)1 << (width - 1));
  if (value > high) return high;
  if (value < low) return low;
  return value;
}

int gmb_sext(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  uint32_t field = width >= 32 ? value : value & ((1u << width) - 1);
  return (int)((field ^ sign) - sign);
}

/* TEQ */
int gmb_teq_out(const int *taps, const int *delay_newest_first, int shift, double *exact) {
  int64_t acc = 0;
  int tap;

  for (tap = 0; tap < GMB_M_TEQ_TAPS; tap++) acc += (int64_t)taps[tap] * delay_newest_first[tap];
  if (exact) *exact = ldexp((double)acc, -shift);
  return (int)gmb_sat(gmb_rs(acc, shift), 24);
}

/* Slicer */
int gmb_level(int v, int limit) {
  int level = 2 * (v >> 11) + 1;
  if (level > limit) return limit;
  if (level < -limit) return -limit;
  return level;
}

void gmb_slice(int zr, int zi, int bits, int *dr, int *di) {
  int half = bits / 2;

  if (bits <= 0) {
    *dr = 0;
    *di = 0;
  } else if (bits == 1) {
    *dr = (zr + zi >= 0) ? 1 : -1;
    *di = *dr;
  } else if (bits == 3) {
    *dr = gmb_level(zr, 3);
    *di = gmb_level(zi, 1);
  } else if (bits % 2 == 0) {
    *dr = gmb_level(zr, (1 << half) - 1);
    *di = gmb_level(zi, (1 << half) - 1);
  } else {
    int corner = 1 << half;
    int limit = 3 * (1 << (half - 1)) - 1;

    *dr = gmb_level(zr, limit);
    *di = gmb_level(zi, limit);

    /* cross constellation: pull the shallower component out of the corner */
    if (abs(*dr) > corner && abs(*di) > corner) {
      if (abs(zr) <= abs(zi))
        *dr = (*dr > 0) ? corner - 1 : -(corner - 1);
      else
        *di = (*di > 0) ? corner - 1 : -(corner - 1);
    }
  }
}

/* Rotor */
void gmb_rotor(int index, int *c, int *s) {
  static int table_c[GMB_ROTOR_STEPS];
  static int table_s[GMB_ROTOR_STEPS];
  static int ready;

  if (!ready) {
    int step;
    for (step = 0; step < GMB_ROTOR_STEPS; step++) {
      double angle = 2.0 * GMB_PI * step / GMB_ROTOR_STEPS;
      table_c[step] = (int)round(GMB_ROTOR_ONE * cos(angle));
      table_s[step] = (int)round(GMB_ROTOR_ONE * sin(angle));
    }
    ready = 1;
  }
  *c = table_c[index & (GMB_ROTOR_STEPS - 1)];
  *s = table_s[index & (GMB_ROTOR_STEPS - 1)];
}

int gmb_rotor_index(int tone, uint32_t slope) {
  uint32_t phase = (uint32_t)tone * slope;
  return (int)(((phase + (1u << 19)) >> 20) & (GMB_ROTOR_STEPS - 1));
}

/* FEQ data path of one tone */
void gmb_feq_tone(int yr, int yi, int cr, int ci, int e, int g, uint32_t slope, int tone,
                  int bits, int *zr, int *zi, int *er, int *ei) {
  int64_t pr = (int64_t)yr * cr - (int64_t)yi * ci;
  int64_t pi = (int64_t)yr * ci + (int64_t)yi * cr;
  int64_t ur = gmb_sat(gmb_rs(pr, e), 24);
  int64_t ui = gmb_sat(gmb_rs(pi, e), 24);
  int64_t vr = gmb_sat(gmb_rs(ur * g, 16), 24);
  int64_t vi = gmb_sat(gmb_rs(ui * g, 16), 24);
  int c;
  int s;
  int dr;
  int di;

  gmb_rotor(gmb_rotor_index(tone, slope), &c, &s);
  *zr = (int)gmb_sat(gmb_rs(vr * c + vi * s, 16), 20);
  *zi = (int)gmb_sat(gmb_rs(vi * c - vr * s, 16), 20);

  if (bits == 0) {
    *er = 0;
    *ei = 0;
    return;
  }
  gmb_slice(*zr, *zi, bits, &dr, &di);
  *er = (int)gmb_sat((int64_t)*zr - 1024 * dr, 16);
  *ei = (int)gmb_sat((int64_t)*zi - 1024 * di, 16);
}

/* Constellation of a bit loading as the slicer's point-set rules define it */
int gmb_constellation(int bits, int *xs, int *ys) {
  int count = 0;
  int half = bits / 2;
  int limit_x;
  int limit_y;
  int x;
  int y;

  if (bits <= 0) return 0;
  if (bits == 1) {
    xs[0] = 1;
    ys[0] = 1;
    xs[1] = -1;
    ys[1] = -1;
    return 2;
  }
  if (bits == 3) {
    limit_x = 3;
    limit_y = 1;
  } else if (bits % 2 == 0) {
    limit_x = (1 << half) - 1;
    limit_y = limit_x;
  } else {
    limit_x = 3 * (1 << (half - 1)) - 1;
    limit_y = limit_x;
  }
  for (x = -limit_x; x <= limit_x; x += 2)
    for (y = -limit_y; y <= limit_y; y += 2) {
      if (bits >= 5 && bits % 2 == 1 && abs(x) > (1 << half) && abs(y) > (1 << half)) continue;
      xs[count] = x;
      ys[count] = y;
      count++;
    }
  return count;
}
