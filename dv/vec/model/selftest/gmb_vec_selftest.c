/* Checks of the vectoring model against independent implementations */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_vec_model.h"

#define US GMB_VEC_DIR_US
#define DS GMB_VEC_DIR_DS
#define LINES GMB_VEC_LINES
#define TONES GMB_VEC_TONES_MAX

typedef __int128 wide_t;

static int failures;
static int checks;
static int complaints_expected;
static long long cycle = 100;
static uint64_t random_state = 0x1234567u;

static uint64_t next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

static long long random_range(long long low, long long high) {
  return low + (long long)(next_random() % (uint64_t)(high - low + 1));
}

static void expect(int condition, const char *what, long long detail) {
  checks++;
  if (condition) return;
  failures++;
  printf("FAIL %s (%lld)\n", what, detail);
}

/* Independent arithmetic: floor division and saturation on 128 bits */
static wide_t floor_div(wide_t value, wide_t divisor) {
  wide_t quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) quotient--;
  return quotient;
}

static wide_t clamp(wide_t value, int width) {
  wide_t high = ((wide_t)1 << (width - 1)) - 1;
  wide_t low = -((wide_t)1 << (width - 1));
  return value > high ? high : (value < low ? low : value);
}

static wide_t round_div(wide_t value, int shift) {
  return floor_div(value + ((wide_t)1 << (shift - 1)), (wide_t)1 << shift);
}

/* APB through the model, with the response we expect as the one seen */
static void apb_write(int addr, int data, int refused) {
  int prdata;
  int pslverr;
  int result = gmb_vec_m_apb(cycle, cycle + 1, 1, addr, data, 0xF, 0, refused, &prdata, &pslverr);
  expect(result == 0, "APB write response", addr);
  cycle += 2;
}

static void apb_read_check(int addr, int seen, int seen_error, const char *what) {
  int prdata;
  int pslverr;
  int result = gmb_vec_m_apb(cycle, cycle + 1, 0, addr, 0, 0, seen, seen_error, &prdata, &pslverr);
  expect(result == 0, what, addr);
  cycle += 2;
}

static int base(int dir) { return dir == US ? 0x400 : 0x800; }


static void write_coef(int dir, int tone, int row, int column, int re, int im) {
  apb_write(base(dir) + 0x0C0, tone | (row << 16) | (column << 20), 0);
  apb_write(base(dir) + 0x0C4, (re & 0xFFFF) | (im << 16), 0);
}

static int32_t coef_re[2][TONES][LINES][LINES];
static int32_t coef_im[2][TONES][LINES][LINES];

static void clear_all(int dir) {
  memset(coef_re[dir], 0, sizeof coef_re[dir]);
  memset(coef_im[dir], 0, sizeof coef_im[dir]);
  apb_write(base(dir) + 0x000, 2, 0);
  cycle += TONES + 10;
  expect(gmb_vec_m_event(GMB_VEC_EV_CLEAR_DONE, dir, cycle) == 0, "clear done accepted", dir);
  cycle += 200;
}

/* Independent reciprocal from the definition, by long division on 128 bits */
static int reference_recip(long long a, long long b, int *r_re, int *r_im, int *r_exp) {
  long long magnitude = llabs(a) > llabs(b) ? llabs(a) : llabs(b);
  int bits = 0;
  int shift;
  wide_t an;
  wide_t bn;
  wide_t q;
  wide_t u_re;
  wide_t u_im;
  if (a == 0 && b == 0) return 0;
  while (bits < 40 && (magnitude >> bits)) bits++;
  shift = bits - 15;
  an = shift >= 0 ? floor_div(a, (wide_t)1 << shift) : (wide_t)a * ((wide_t)1 << -shift);
  bn = shift >= 0 ? floor_div(b, (wide_t)1 << shift) : (wide_t)b * ((wide_t)1 << -shift);
  q = an * an + bn * bn;
  u_re = an * ((wide_t)1 << 28);
  u_im = -bn * ((wide_t)1 << 28);
  *r_re = (int)((u_re < 0 ? -1 : 1) * floor_div(2 * (u_re < 0 ? -u_re : u_re) + q, 2 * q));
  *r_im = (int)((u_im < 0 ? -1 : 1) * floor_div(2 * (u_im < 0 ? -u_im : u_im) + q, 2 * q));
  *r_exp = 28 + shift;
  return 1;
}

static void test_reciprocal(void) {
  int trial;
  long double worst = 0;
  for (trial = 0; trial < 200000; trial++) {
    int width = (int)random_range(1, 32);
    long long a = random_range(-(1LL << (width - 1)), (1LL << (width - 1)) - 1);
    long long b = random_range(-(1LL << (width - 1)), (1LL << (width - 1)) - 1);
    int r_re, r_im, r_exp, valid;
    int e_re, e_im, e_exp, e_valid;
    if (trial < 8) {
      static const long long corners[8][2] = {{0, 0},         {1, 0},        {0, -1},
                                              {-2147483648LL, 0}, {2147483647, 2147483647},
                                              {-2147483648LL, -2147483648LL}, {16384, 0},
                                              {-1, 1}};
      a = corners[trial][0];
      b = corners[trial][1];
    }
    valid = gmb_vec_recip((int)a, (int)b, &r_re, &r_im, &r_exp);
    e_valid = reference_recip(a, b, &e_re, &e_im, &e_exp);
    expect(valid == e_valid, "reciprocal validity", trial);
    if (!e_valid) {
      expect(r_re == 0 && r_im == 0 && r_exp == 0, "invalid reciprocal reads 0", trial);
      continue;
    }
    expect(r_re == e_re && r_im == e_im && r_exp == e_exp, "reciprocal bits", trial);
    expect(r_re >= -16384 && r_re <= 16384 && r_im >= -16384 && r_im <= 16384, "reciprocal range",
           trial);
    expect(r_exp >= 14 && r_exp <= 45, "reciprocal exponent range", r_exp);
    {
      long double d_re = a;
      long double d_im = b;
      long double power = d_re * d_re + d_im * d_im;
      long double true_re = d_re / power;
      long double true_im = -d_im / power;
      long double scale = 1.0L;
      long double got_re;
      long double got_im;
      long double error;
      int index;
      for (index = 0; index < r_exp; index++) scale /= 2;
      got_re = r_re * scale;
      got_im = r_im * scale;
      error = ((got_re - true_re) * (got_re - true_re) + (got_im - true_im) * (got_im - true_im)) /
              (true_re * true_re + true_im * true_im);
      if (error > worst) worst = error;
    }
  }
  /* 15-bit normalized parts, so the relative error stays near 2^-14 */
  expect(worst < 1.0L / (1 << 24), "reciprocal against long double 1/D", (long long)(worst * 1e12));
  printf("reciprocal: worst relative squared error %.3Le\n", worst);
}

/* Configuration for the data-path tests */
static void setup_direction(int dir, int log2n, int vec_mask, int adapt_mask, int band_lo,
                            int band_hi) {
  apb_write(base(dir) + 0x010, log2n, 0);
  apb_write(base(dir) + 0x014, band_lo | (band_hi << 16), 0);
  apb_write(base(dir) + 0x008, vec_mask, 0);
  apb_write(base(dir) + 0x00C, adapt_mask, 0);
}

static int symbol_re[LINES][TONES];
static int symbol_im[LINES][TONES];
static int seen_re[TONES];
static int seen_im[TONES];
static int expected_re[TONES];
static int expected_im[TONES];

/* Transfer offsets of an output that sends one tone every two cycles */
static int sent_offsets[TONES];

static void pace_offsets(void) {
  int tone;
  for (tone = 0; tone < TONES; tone++) sent_offsets[tone] = 2 * tone;
}

static int end_symbol(int dir, long long first, long long last) {
  return gmb_vec_m_out_end(dir, first, last, last, sent_offsets, seen_re, seen_im, expected_re,
                           expected_im);
}

static void random_coefficients(int dir, int tones) {
  int tone;
  int row;
  int column;
  for (tone = 0; tone < tones; tone++)
    for (row = 0; row < LINES; row++)
      for (column = 0; column < LINES; column++) {
        if (row == column) continue;
        coef_re[dir][tone][row][column] = (int32_t)random_range(-32768, 32767);
        coef_im[dir][tone][row][column] = (int32_t)random_range(-32768, 32767);
        if (tone % 5 == 0) {
          coef_re[dir][tone][row][column] >>= 6;
          coef_im[dir][tone][row][column] >>= 6;
        }
        write_coef(dir, tone, row, column, coef_re[dir][tone][row][column],
                   coef_im[dir][tone][row][column]);
      }
}

static void random_symbol(int dir, int line, int tones) {
  int width = dir == US ? 32 : 16;
  int tone;
  for (tone = 0; tone < tones; tone++) {
    int narrow = (int)random_range(4, width);
    long long limit = 1LL << (narrow - 1);
    symbol_re[line][tone] = (int)random_range(-limit, limit - 1);
    symbol_im[line][tone] = (int)random_range(-limit, limit - 1);
  }
}

static long long send_symbol(int dir, int line, int tuser, int tones) {
  long long first = cycle;
  int verdict;
  cycle += tones;
  verdict = gmb_vec_m_in_symbol(dir, first, cycle, line, tuser, tones, symbol_re[line],
                                symbol_im[line]);
  cycle += 1;
  return verdict;
}

/* Direct computation of an output tone */
static void reference_tone(int dir, int line, int tone, int mask, int band_lo, int band_hi,
                           int *out_re, int *out_im, int *clamped) {
  int width = dir == US ? 32 : 16;
  wide_t acc_re = 0;
  wide_t acc_im = 0;
  wide_t sum_re;
  wide_t sum_im;
  int column;
  *clamped = 0;
  if (tone < band_lo || tone > band_hi) {
    *out_re = symbol_re[line][tone];
    *out_im = symbol_im[line][tone];
    return;
  }
  for (column = 0; column < LINES; column++) {
    if (column == line || !((mask >> column) & 1)) continue;
    acc_re += (wide_t)coef_re[dir][tone][line][column] * symbol_re[column][tone] -
              (wide_t)coef_im[dir][tone][line][column] * symbol_im[column][tone];
    acc_im += (wide_t)coef_re[dir][tone][line][column] * symbol_im[column][tone] +
              (wide_t)coef_im[dir][tone][line][column] * symbol_re[column][tone];
  }
  sum_re = symbol_re[line][tone] + floor_div(acc_re + 8192, 16384);
  sum_im = symbol_im[line][tone] + floor_div(acc_im + 8192, 16384);
  *out_re = (int)clamp(sum_re, width);
  *out_im = (int)clamp(sum_im, width);
  *clamped = *out_re != sum_re || *out_im != sum_im;
}

static int receive_symbol(int dir, int line, int tuser, int tones, int mask, int band_lo,
                          int band_hi, int *clamps) {
  int out_line;
  int out_tuser;
  int out_tones;
  int begin = gmb_vec_m_out_begin(dir, cycle, &out_line, &out_tuser, &out_tones);
  long long first = cycle;
  int tone;
  int mismatches;
  expect(begin == GMB_VEC_OUT_OK, "output symbol due", begin);
  expect(out_line == line && out_tuser == tuser && out_tones == tones, "output order", out_line);
  for (tone = 0; tone < tones; tone++) {
    int clamped = 0;
    if (mask >= 0)
      reference_tone(dir, line, tone, mask, band_lo, band_hi, &seen_re[tone], &seen_im[tone],
                     &clamped);
    else {
      seen_re[tone] = symbol_re[line][tone];
      seen_im[tone] = symbol_im[line][tone];
    }
    *clamps += clamped;
  }
  cycle += 2 * tones;
  mismatches = end_symbol(dir, first, cycle);
  cycle += 1;
  return mismatches;
}

static void test_matrix(int dir) {
  int log2n = 9;
  int tones = 1 << (log2n - 1);
  int mask = 0xB;
  int band_lo = 3;
  int band_hi = 200;
  int line;
  int clamps_expected = 0;
  int clamps_seen = 0;
  int mismatches = 0;
  int sat_total = 0;

  gmb_vec_m_reset(cycle);
  cycle += 3;
  clear_all(dir);
  random_coefficients(dir, tones);
  setup_direction(dir, log2n, mask, 0, band_lo, band_hi);
  cycle += 500;

  for (line = 0; line < LINES; line++) random_symbol(dir, line, tones);
  /* Line 2 is not vectored and passes first, then the set of seq 7 */
  expect(send_symbol(dir, 2, 7, tones) == GMB_VEC_SYM_PASS, "unvectored line passes", 2);
  expect(send_symbol(dir, 0, 7, tones) == GMB_VEC_SYM_MEMBER, "member", 0);
  expect(send_symbol(dir, 1, 7, tones) == GMB_VEC_SYM_MEMBER, "member", 1);
  expect(send_symbol(dir, 3, 7, tones) == GMB_VEC_SYM_MEMBER, "member", 3);
  mismatches += receive_symbol(dir, 2, 7, tones, -1, 0, 0, &clamps_seen);
  for (line = 0; line < LINES; line++) {
    int clamps = 0;
    if (line == 2) continue;
    mismatches += receive_symbol(dir, line, 7, tones, mask, band_lo, band_hi, &clamps);
    clamps_expected += clamps;
  }
  expect(mismatches == 0, "matrix against the direct computation", mismatches);
  for (line = 0; line < LINES; line++) sat_total += gmb_vec_m_counter(base(dir) + 0x090 + 4 * line);
  expect(sat_total == clamps_expected, "SAT counts", sat_total);
  expect(clamps_expected > 0 && clamps_expected < 3 * (band_hi - band_lo + 1),
         "saturation exercised", clamps_expected);

  /* A wrong value must be caught */
  random_symbol(dir, 0, tones);
  random_symbol(dir, 1, tones);
  random_symbol(dir, 3, tones);
  send_symbol(dir, 0, 8, tones);
  send_symbol(dir, 1, 8, tones);
  send_symbol(dir, 3, 8, tones);
  {
    int out_line, out_tuser, out_tones, tone, clamped;
    long long first = cycle;
    gmb_vec_m_out_begin(dir, cycle, &out_line, &out_tuser, &out_tones);
    for (tone = 0; tone < tones; tone++)
      reference_tone(dir, 0, tone, mask, band_lo, band_hi, &seen_re[tone], &seen_im[tone],
                     &clamped);
    seen_im[50] ^= 1;
    cycle += 2 * tones;
    expect(end_symbol(dir, first, cycle) == 1,
           "a changed tone is caught", dir);
  }
  printf("matrix %s: %d clamped tones, all tones match\n", dir == US ? "upstream" : "downstream",
         clamps_expected);
}

/* Sync reference against a step-by-step count */
static void test_sync(int dir) {
  int period = 7;
  int index = 65500;
  int phase = 3;
  int count = 65534;
  int ref_index = 65400;
  int ref_phase = 3;
  int ref_count = 65534;
  int seq;
  int round;
  int offset = 1234;
  int syncs_expected = 0;

  gmb_vec_m_reset(cycle);
  cycle += 3;
  setup_direction(dir, 9, 0x1, 0, 0, 255);
  apb_write(base(dir) + 0x01C, period, 0);
  apb_write(base(dir) + 0x040, offset, 0);
  apb_write(base(dir) + 0x020, ref_index, 0);
  apb_write(base(dir) + 0x024, ref_phase, 0);
  apb_write(base(dir) + 0x028, ref_count, 0);
  index = ref_index;
  phase = ref_phase;
  count = ref_count;
  memset(symbol_re, 0, sizeof symbol_re);
  memset(symbol_im, 0, sizeof symbol_im);

  seq = (ref_index + offset + 1) & 0xFFFF;
  for (round = 0; round < 3000; round++) {
    int set_index = (seq - offset) & 0xFFFF;
    int got_index, got_phase, got_count;
    int clamps = 0;
    int step;
    send_symbol(dir, 0, seq, 256);
    receive_symbol(dir, 0, seq, 256, -1, 0, 0, &clamps);
    for (step = 0; index != set_index; step++) {
      index = (index + 1) & 0xFFFF;
      phase++;
      if (phase == period) {
        phase = 0;
        count = (count + 1) & 0xFFFF;
      }
    }
    if (phase == 0) syncs_expected++;
    gmb_vec_m_sync_ref(dir, &got_index, &got_phase, &got_count);
    expect(got_index == index && got_phase == phase && got_count == count,
           "sync reference against the step count", round);
    seq = (seq + (int)random_range(1, round % 50 == 0 ? 400 : 3)) & 0xFFFF;
  }
  {
    int last_count, last_complete;
    expect(gmb_vec_m_sync_sets(dir, &last_count, &last_complete) == syncs_expected,
           "sync sets counted", syncs_expected);
  }
  /* Read back the committed reference */
  apb_read_check(base(dir) + 0x028, count, 0, "SYNC_COUNT reads the reference");
  /* A phase not below the period is refused at the commit */
  apb_write(base(dir) + 0x024, period, 0);
  apb_write(base(dir) + 0x028, 5, 1);
  printf("sync %s: %d sets across the wrap, %d sync sets\n", dir == US ? "upstream" : "downstream",
         3000, syncs_expected);
}

/* Clears against a direct model of rows and columns */
static void test_clears(int dir) {
  int tones = 64;
  int lines = 0x5;
  int tone;
  int row;
  int column;
  int bad = 0;

  gmb_vec_m_reset(cycle);
  cycle += 3;
  clear_all(dir);
  random_coefficients(dir, tones);
  apb_write(base(dir) + 0x000, lines << 4, 0);
  /* A second clear while one runs is refused */
  apb_write(base(dir) + 0x000, 2, 1);
  /* Adding a line being cleared is refused, adding another is taken */
  apb_write(base(dir) + 0x008, 0x1, 1);
  apb_write(base(dir) + 0x008, 0x2, 0);
  /* A write meeting the running clear on its row may land before or after it */
  write_coef(dir, 7, 0, 2, 0x1111, 0x2222);
  write_coef(dir, 8, 0, 2, 0x3333, 0x4444);
  apb_write(base(dir) + 0x0C0, 7 | (0 << 16) | (2 << 20), 0);
  apb_read_check(base(dir) + 0x0C4, 0, 0, "write cleared by the running clear");
  apb_write(base(dir) + 0x0C0, 8 | (0 << 16) | (2 << 20), 0);
  apb_read_check(base(dir) + 0x0C4, 0x44443333, 0, "write after the running clear");
  {
    int prdata, pslverr;
    expect(gmb_vec_m_apb(cycle, cycle + 1, 0, base(dir) + 0x0C4, 0, 0, 0x12345678, 0, &prdata,
                         &pslverr) == 2,
           "a third value is caught", dir);
    cycle += 2;
  }
  apb_read_check(0x000C, (1 << (9 + dir)) | (1 << (4 + dir)), 0, "VEC_REFUSED and CLEAR_DONE raised");
  cycle += TONES;
  gmb_vec_m_event(GMB_VEC_EV_CLEAR_DONE, dir, cycle);
  cycle += 100;
  for (tone = 0; tone < tones; tone++)
    for (row = 0; row < LINES; row++)
      for (column = 0; column < LINES; column++) {
        int word = gmb_vec_m_coef(dir, tone, row, column);
        int want_re = coef_re[dir][tone][row][column];
        int want_im = coef_im[dir][tone][row][column];
        if (row == column) {
          bad += word != 0x4000;
          continue;
        }
        if (((lines >> row) & 1) || ((lines >> column) & 1)) want_re = want_im = 0;
        if (tone == 8 && row == 0 && column == 2) {
          want_re = 0x3333;
          want_im = 0x4444;
        }
        if ((int16_t)(word & 0xFFFF) != want_re || (int16_t)(word >> 16) != want_im) {
          bad++;
          printf("tone %d row %d column %d: model 0x%08X, expected %d %d\n", tone, row, column,
                 (unsigned)word, want_re, want_im);
        }
      }
  expect(bad == 0, "line clear of rows and columns", bad);
  /* The window reads the same */
  apb_write(base(dir) + 0x0C0, 5 | (1 << 16) | (3 << 20), 0);
  apb_read_check(base(dir) + 0x0C4,
                 (coef_re[dir][5][1][3] & 0xFFFF) | (coef_im[dir][5][1][3] << 16), 0,
                 "COEF_DATA read after a clear");
  apb_write(base(dir) + 0x0C0, 5 | (2 << 16) | (3 << 20), 0);
  apb_read_check(base(dir) + 0x0C4, 0, 0, "COEF_DATA read of a cleared row");
  printf("clears %s: line mask 0x%X\n", dir == US ? "upstream" : "downstream", lines);
}

/* Registers: ranges, refusals and reset values */
static void test_registers(void) {
  gmb_vec_m_reset(cycle);
  cycle += 3;
  apb_read_check(0x0000, 0x47565831, 0, "ID");
  apb_write(0x0000, 0, 1);
  apb_read_check(0x0410, 13, 0, "LOG2N reset");
  apb_read_check(0x0814, 0x0FFF0000, 0, "BAND reset");
  apb_read_check(0x041C, 257, 0, "SYNC_PERIOD reset");
  apb_read_check(0x0838, 4, 0, "ERR_AGE reset");
  apb_read_check(0x0450, 0x404, 0, "STEP reset");
  apb_write(0x0410, 8, 1);
  apb_write(0x0410, 14, 1);
  apb_write(0x0410, 9, 0);
  apb_read_check(0x0410, 9, 0, "LOG2N written");
  apb_write(0x0414, 20 | (10 << 16), 1);
  apb_write(0x042C, 9, 1);
  apb_write(0x042C, 8, 0);
  apb_write(0x0430, 3, 1);
  apb_write(0x0438, 3, 1);
  apb_write(0x04A0, 0, 1);
  apb_write(0x08D0, 0, 1);
  apb_write(0x0404, 0, 1);
  apb_write(0x04DC, 0, 1);
  apb_read_check(0x0402, 0, 1, "unaligned read");
  apb_read_check(0x0400, 0, 1, "CTRL read refused with data 0");
  {
    int prdata, pslverr;
    expect(gmb_vec_m_apb(cycle, cycle + 1, 0, 0x0400, 0, 0, 0, 0, &prdata, &pslverr) == 1,
           "a CTRL read without PSLVERR is caught", 0);
    expect(gmb_vec_m_apb(cycle, cycle + 1, 0, 0x0400, 0, 0, 5, 1, &prdata, &pslverr) == 2,
           "CTRL read data other than 0 is caught", 0);
    cycle += 2;
  }
  apb_write(0x0420, 77, 0);
  apb_write(0x0424, 3, 0);
  apb_read_check(0x0420, 0, 0, "SYNC_INDEX reads the reference, not the staged write");
  apb_read_check(0x0424, 0, 0, "SYNC_PHASE reads the reference");
  {
    int prdata, pslverr;
    expect(gmb_vec_m_apb(cycle, cycle + 1, 0, 0x0420, 0, 0, 77, 0, &prdata, &pslverr) == 2,
           "a staged SYNC_INDEX read back is caught", 0);
    cycle += 2;
  }
  apb_write(0x0428, 9, 0);
  apb_read_check(0x0420, 77, 0, "SYNC_INDEX after the commit");
  apb_read_check(0x0424, 3, 0, "SYNC_PHASE after the commit");
  apb_read_check(0x0428, 9, 0, "SYNC_COUNT after the commit");
  apb_read_check(0x0030, 0, 1, "unmapped global");
  apb_read_check(0x0C00, 0, 1, "unmapped block");
  apb_read_check(0x0580, 0, 1, "past the pilots");
  {
    int prdata, pslverr;
    expect(gmb_vec_m_apb(cycle, cycle + 1, 1, 0x0408, 3, 0x7, 0, 1, &prdata, &pslverr) == 0,
           "partial strobe refused", 0);
    cycle += 2;
  }
  apb_read_check(0x0408, 0, 0, "refused write had no effect");
  apb_write(0x0500 + 0x20 * 3 + 4 * 7, 0xDEADBEEF, 0);
  apb_read_check(0x0500 + 0x20 * 3 + 4 * 7, (int)0xDEADBEEF, 0, "pilot word");
  apb_write(0x08C8, 4095, 0);
  apb_write(0x08CC, 0xA5, 0);
  apb_read_check(0x08C8, 0, 0, "PATTERN_ADDR wraps");
  apb_write(0x08C8, 4095, 0);
  apb_read_check(0x08CC, 0xA5, 0, "PATTERN_DATA");
  apb_write(0x04C0, 7 | (2 << 16) | (2 << 20), 0);
  apb_read_check(0x04C4, 0x4000, 0, "diagonal reads one");
  /* Reciprocal snapshot through the window */
  {
    int r_re, r_im, r_exp;
    reference_recip(-123456, 7890123, &r_re, &r_im, &r_exp);
    apb_write(0x04D0, 9 | (1 << 16), 0);
    apb_write(0x04D4, -123456, 0);
    apb_write(0x04D8, 7890123, 0);
    cycle += 100;
    apb_read_check(0x04D4, -123456, 0, "DIAG_D_RE");
    apb_read_check(0x04D8, 7890123, 0, "DIAG_D_IM from the snapshot");
    apb_read_check(0x04DC, (r_re & 0xFFFF) | (r_im << 16), 0, "DIAG_R");
    apb_read_check(0x04E0, (int)(0x80000000u | (unsigned)r_exp), 0, "DIAG_R_EXP");
  }
  printf("registers: ranges, refusals and windows\n");
}

/* Downstream report rules and the precoder update */
static void test_reports(void) {
  int log2n = 9;
  int tones = 256;
  int mask = 0xF;
  int adapt = 0xB;
  int scale = 3;
  int step1 = 2;
  int decim = 1;
  int band_lo = 10;
  int band_hi = 100;
  int line;
  int tone;
  int verdicts[5] = {0};
  int expected_verdicts[5] = {0};
  uint8_t pattern[TONES];
  uint32_t pilot[LINES][8];
  int bad = 0;

  gmb_vec_m_reset(cycle);
  cycle += 3;
  clear_all(DS);
  random_coefficients(DS, tones);
  setup_direction(DS, log2n, mask, adapt, band_lo, band_hi);
  apb_write(0x0830, scale, 0);
  apb_write(0x0834, decim, 0);
  apb_write(0x0854, step1, 0);
  apb_write(0x081C, 4, 0);
  apb_write(0x082C, 2, 0);
  for (line = 0; line < LINES; line++) {
    int word;
    for (word = 0; word < 8; word++) {
      pilot[line][word] = (uint32_t)next_random();
      apb_write(0x0900 + 0x20 * line + 4 * word, (int)pilot[line][word], 0);
    }
  }
  apb_write(0x08C8, 0, 0);
  for (tone = 0; tone < TONES; tone++) {
    pattern[tone] = (uint8_t)next_random();
    apb_write(0x08CC, pattern[tone], 0);
  }
  /* Reference: set index 99 at phase 3 of 4, count 41, so set 100 is sync 42 */
  apb_write(0x0820, 99, 0);
  apb_write(0x0824, 3, 0);
  apb_write(0x0828, 41, 0);
  cycle += 500;

  /* Sync set 100 complete, sync set 104 incomplete (line 2 missing, closed by time-out) */
  for (line = 0; line < LINES; line++) {
    random_symbol(DS, line, tones);
    send_symbol(DS, line, 100, tones);
  }
  for (line = 0; line < LINES; line++) {
    int clamps = 0;
    bad += receive_symbol(DS, line, 100, tones, mask, band_lo, band_hi, &clamps);
  }
  apb_write(0x0818, 5000, 0);
  for (line = 0; line < LINES; line++) {
    if (line == 2) continue;
    random_symbol(DS, line, tones);
    send_symbol(DS, line, 104, tones);
  }
  cycle += 6000;
  for (line = 0; line < LINES; line++) {
    int clamps = 0;
    int saved_re[TONES];
    int saved_im[TONES];
    if (line == 2) continue;
    memcpy(saved_re, symbol_re[2], sizeof saved_re);
    memcpy(saved_im, symbol_im[2], sizeof saved_im);
    memset(symbol_re[2], 0, sizeof symbol_re[2]);
    memset(symbol_im[2], 0, sizeof symbol_im[2]);
    bad += receive_symbol(DS, line, 104, tones, mask, band_lo, band_hi, &clamps);
    memcpy(symbol_re[2], saved_re, sizeof saved_re);
    memcpy(symbol_im[2], saved_im, sizeof saved_im);
  }
  expect(bad == 0, "incomplete set outputs with a zero member", bad);
  expect(gmb_vec_m_counter(0x0860 + 8) == 1, "MISSING of line 2", gmb_vec_m_counter(0x0868));

  /* Samples: applied, and one of every drop rule */
  {
    static const struct {
      int line;
      int tone;
      int count;
      int verdict;
    } samples[] = {
        {0, 10, 42, GMB_VEC_ERR_APPLIED},     {1, 57, 42, GMB_VEC_ERR_APPLIED},
        {3, 100, 42, GMB_VEC_ERR_APPLIED},    {0, 57, 42, GMB_VEC_ERR_APPLIED},
        {2, 20, 42, GMB_VEC_ERR_DROP_ADAPT},  {0, 9, 42, GMB_VEC_ERR_DROP_BAND},
        {0, 101, 42, GMB_VEC_ERR_DROP_BAND},  {1, 20, 43, GMB_VEC_ERR_DROP_INCOMPLETE},
        {1, 20, 41, GMB_VEC_ERR_DROP_AGE},    {1, 20, 44, GMB_VEC_ERR_DROP_AGE},
        {3, 99, 42, GMB_VEC_ERR_APPLIED},
    };
    int index;
    for (index = 0; index < (int)(sizeof samples / sizeof samples[0]); index++) {
      int e_re = (int)random_range(-32768, 32767);
      int e_im = (int)random_range(-32768, 32767);
      int data = (e_re & 0xFFFF) | (e_im << 16);
      int verdict = gmb_vec_m_err_sample(cycle, samples[index].line,
                                         samples[index].tone | (samples[index].count << 12), data,
                                         1);
      cycle += 3;
      expect(verdict == samples[index].verdict, "report rule", index);
      verdicts[verdict]++;
      expected_verdicts[samples[index].verdict]++;
      if (samples[index].verdict != GMB_VEC_ERR_APPLIED) continue;

      /* Direct precoder update */
      {
        int i = samples[index].line;
        int k = samples[index].tone;
        int t = samples[index].count;
        int entry = t & 3;
        int shift = scale + 1 + step1 * (i == 1) + 4 * (i != 1) - 14;
        int target;
        int j;
        for (target = k; target < k + (1 << decim) && target <= band_hi; target++)
          for (j = 0; j < LINES; j++) {
            int sign;
            int x_re;
            int x_im;
            wide_t g_re;
            wide_t g_im;
            wide_t delta_re;
            wide_t delta_im;
            if (j == i) continue;
            sign = ((pilot[j][entry >> 5] >> (entry & 31)) & 1) ? -1 : 1;
            x_re = ((pattern[k] >> (2 * j)) & 1) ? -sign : sign;
            x_im = ((pattern[k] >> (2 * j + 1)) & 1) ? -sign : sign;
            g_re = (wide_t)e_re * x_re + (wide_t)e_im * x_im;
            g_im = (wide_t)e_im * x_re - (wide_t)e_re * x_im;
            delta_re = shift <= 0 ? g_re * ((wide_t)1 << -shift) : round_div(g_re, shift);
            delta_im = shift <= 0 ? g_im * ((wide_t)1 << -shift) : round_div(g_im, shift);
            coef_re[DS][target][i][j] = (int32_t)clamp(coef_re[DS][target][i][j] - delta_re, 16);
            coef_im[DS][target][i][j] = (int32_t)clamp(coef_im[DS][target][i][j] - delta_im, 16);
          }
      }
    }
  }
  for (tone = 0; tone < tones; tone++) {
    int i;
    int j;
    for (i = 0; i < LINES; i++)
      for (j = 0; j < LINES; j++) {
        int word;
        if (i == j) continue;
        word = gmb_vec_m_coef(DS, tone, i, j);
        bad += (int16_t)(word & 0xFFFF) != coef_re[DS][tone][i][j] ||
               (int16_t)(word >> 16) != coef_im[DS][tone][i][j];
      }
  }
  expect(bad == 0, "precoder updates against the direct computation", bad);
  expect(gmb_vec_m_counter(0x0014) == expected_verdicts[0], "ERR_APPLIED", verdicts[0]);
  expect(gmb_vec_m_counter(0x0018) == expected_verdicts[1], "ERR_DROP_AGE", verdicts[1]);
  expect(gmb_vec_m_counter(0x001C) == expected_verdicts[2], "ERR_DROP_ADAPT", verdicts[2]);
  expect(gmb_vec_m_counter(0x0020) == expected_verdicts[3], "ERR_DROP_INCOMPLETE", verdicts[3]);
  expect(gmb_vec_m_counter(0x0024) == expected_verdicts[4], "ERR_DROP_BAND", verdicts[4]);
  expect(gmb_vec_m_counter(0x08A4) == 3, "ERR_DROP of line 1", gmb_vec_m_counter(0x08A4));
  cycle += 200;
  gmb_vec_m_event(GMB_VEC_EV_SETTLED, DS, cycle);
  cycle += 200;
  apb_read_check(0x0014, expected_verdicts[0], 0, "ERR_APPLIED read");
  apb_write(0x0014, 0, 0);
  apb_read_check(0x0014, 0, 0, "a counter write clears it");
  printf("reports: %d applied, %d dropped by the four rules\n", verdicts[0],
         verdicts[1] + verdicts[2] + verdicts[3] + verdicts[4]);
}

/* Upstream sync errors and the canceller update */
static void test_upstream_update(void) {
  int log2n = 9;
  int tones = 256;
  int mask = 0xF;
  int adapt = 0x7;
  int decim = 2;
  int band_lo = 4;
  int band_hi = 251;
  int line;
  int tone;
  int count = 9;
  int bad = 0;
  int step[LINES] = {3, 4, 5, 0};
  int dstep[LINES] = {2, 6, 4, 0};
  static int diag_re[LINES][TONES];
  static int diag_im[LINES][TONES];
  static int z_re[LINES][TONES];
  static int z_im[LINES][TONES];
  uint8_t pattern[TONES];
  uint32_t pilot[LINES][8];

  gmb_vec_m_reset(cycle);
  cycle += 3;
  clear_all(US);
  random_coefficients(US, tones);
  setup_direction(US, log2n, mask, adapt, band_lo, band_hi);
  apb_write(0x0434, decim, 0);
  apb_write(0x041C, 0, 0);
  apb_write(0x042C, 3, 0);
  for (line = 0; line < LINES; line++) {
    int word;
    apb_write(0x0450 + 4 * line, step[line] | (dstep[line] << 8), 0);
    for (word = 0; word < 8; word++) {
      pilot[line][word] = (uint32_t)next_random();
      apb_write(0x0500 + 0x20 * line + 4 * word, (int)pilot[line][word], 0);
    }
    for (tone = 0; tone < TONES; tone++) {
      int narrow = (int)random_range(1, 32);
      long long limit = 1LL << (narrow - 1);
      diag_re[line][tone] = (int)random_range(-limit, limit - 1);
      diag_im[line][tone] = (int)random_range(-limit, limit - 1);
      if (tone == 40 && line == 1) diag_re[line][tone] = diag_im[line][tone] = 0;
      if (tone >= tones) continue;
      apb_write(0x04D0, tone | (line << 16), 0);
      apb_write(0x04D4, diag_re[line][tone], 0);
      apb_write(0x04D8, diag_im[line][tone], 0);
    }
  }
  apb_write(0x04C8, 0, 0);
  for (tone = 0; tone < TONES; tone++) {
    pattern[tone] = (uint8_t)next_random();
    apb_write(0x04CC, pattern[tone], 0);
  }
  /* Period 0 refuses a commit, so take period 8 for the reference */
  apb_write(0x0420, 300, 0);
  apb_write(0x0424, 0, 0);
  apb_write(0x0428, count, 1);
  apb_write(0x041C, 8, 0);
  apb_write(0x0420, 300, 0);
  apb_write(0x0424, 0, 0);
  apb_write(0x0428, count - 1, 0);
  cycle += 500;

  for (line = 0; line < LINES; line++) {
    random_symbol(US, line, tones);
    send_symbol(US, line, 308, tones);
  }
  for (line = 0; line < LINES; line++) {
    int clamps = 0;
    bad += receive_symbol(US, line, 308, tones, mask, band_lo, band_hi, &clamps);
    memcpy(z_re[line], seen_re, sizeof z_re[line]);
    memcpy(z_im[line], seen_im, sizeof z_im[line]);
  }
  expect(bad == 0, "sync set outputs", bad);
  {
    int last_count, last_complete;
    gmb_vec_m_sync_sets(US, &last_count, &last_complete);
    expect(last_count == count && last_complete, "upstream sync set of the expected count",
           last_count);
  }

  /* Direct computation of the update */
  for (tone = band_lo; tone <= band_hi; tone += 1 << decim) {
    wide_t e_re[LINES];
    wide_t e_im[LINES];
    int x_re[LINES];
    int x_im[LINES];
    int r_re[LINES];
    int r_im[LINES];
    int r_exp[LINES];
    int r_valid[LINES];
    int entry = count & 7;
    int target;
    for (line = 0; line < LINES; line++) {
      int sign = ((pilot[line][entry >> 5] >> (entry & 31)) & 1) ? -1 : 1;
      x_re[line] = ((pattern[tone] >> (2 * line)) & 1) ? -sign : sign;
      x_im[line] = ((pattern[tone] >> (2 * line + 1)) & 1) ? -sign : sign;
      e_re[line] = clamp((wide_t)z_re[line][tone] - ((wide_t)diag_re[line][tone] * x_re[line] -
                                                     (wide_t)diag_im[line][tone] * x_im[line]),
                         32);
      e_im[line] = clamp((wide_t)z_im[line][tone] - ((wide_t)diag_re[line][tone] * x_im[line] +
                                                     (wide_t)diag_im[line][tone] * x_re[line]),
                         32);
      r_valid[line] = reference_recip(diag_re[line][tone], diag_im[line][tone], &r_re[line],
                                      &r_im[line], &r_exp[line]);
    }
    for (target = tone; target < tone + (1 << decim) && target <= band_hi; target++) {
      int i;
      int j;
      for (i = 0; i < LINES; i++) {
        if (!((adapt >> i) & 1)) continue;
        for (j = 0; j < LINES; j++) {
          wide_t g_re;
          wide_t g_im;
          wide_t v_re;
          wide_t v_im;
          int shift;
          if (j == i || !r_valid[j]) continue;
          g_re = e_re[i] * x_re[j] + e_im[i] * x_im[j];
          g_im = e_im[i] * x_re[j] - e_re[i] * x_im[j];
          v_re = g_re * r_re[j] - g_im * r_im[j];
          v_im = g_re * r_im[j] + g_im * r_re[j];
          shift = r_exp[j] - 13 + step[i];
          coef_re[US][target][i][j] =
              (int32_t)clamp(coef_re[US][target][i][j] - round_div(v_re, shift), 16);
          coef_im[US][target][i][j] =
              (int32_t)clamp(coef_im[US][target][i][j] - round_div(v_im, shift), 16);
        }
      }
      for (i = 0; i < LINES; i++) {
        wide_t g_re = e_re[i] * x_re[i] + e_im[i] * x_im[i];
        wide_t g_im = e_im[i] * x_re[i] - e_re[i] * x_im[i];
        int d = dstep[i];
        diag_re[i][target] = (int)clamp(
            diag_re[i][target] + floor_div(g_re + ((wide_t)1 << d), (wide_t)1 << (d + 1)), 32);
        diag_im[i][target] = (int)clamp(
            diag_im[i][target] + floor_div(g_im + ((wide_t)1 << d), (wide_t)1 << (d + 1)), 32);
      }
    }
  }
  {
    int coef_bad = 0;
    int diag_bad = 0;
    int i;
    int j;
    for (tone = 0; tone < tones; tone++)
      for (i = 0; i < LINES; i++) {
        int d_re, d_im, r_re, r_im, r_exp;
        gmb_vec_m_diag(i, tone, &d_re, &d_im, &r_re, &r_im, &r_exp);
        diag_bad += d_re != diag_re[i][tone] || d_im != diag_im[i][tone];
        for (j = 0; j < LINES; j++) {
          int word;
          if (i == j) continue;
          word = gmb_vec_m_coef(US, tone, i, j);
          coef_bad += (int16_t)(word & 0xFFFF) != coef_re[US][tone][i][j] ||
                      (int16_t)(word >> 16) != coef_im[US][tone][i][j];
        }
      }
    expect(coef_bad == 0, "canceller update against the direct computation", coef_bad);
    expect(diag_bad == 0, "direct-path update against the direct computation", diag_bad);
  }
  cycle += 1000;
  expect(gmb_vec_m_event(GMB_VEC_EV_UPDATE_DONE, US, cycle) == 0, "update done", 0);
  expect(gmb_vec_m_counter(0x002C) == 1, "US_SYNC_DONE", gmb_vec_m_counter(0x002C));
  printf("upstream update: errors, canceller and direct path match\n");
}

/* Membership: LATE, SIZE, MISSING and the time-out */
static void test_membership(void) {
  int tones = 256;
  int clamps = 0;
  int line;
  gmb_vec_m_reset(cycle);
  cycle += 3;
  clear_all(US);
  setup_direction(US, 9, 0x3, 0, 0, 255);
  apb_write(0x0418, 3000, 0);
  cycle += 100;
  for (line = 0; line < LINES; line++) random_symbol(US, line, tones);

  /* Wrong size opens a set that stays open */
  expect(send_symbol(US, 0, 10, 128) == GMB_VEC_SYM_SIZE, "wrong size", 0);
  expect(send_symbol(US, 0, 10, tones) == GMB_VEC_SYM_MEMBER, "member after a wrong size", 0);
  expect(send_symbol(US, 0, 10, tones) == GMB_VEC_SYM_LATE, "duplicate", 0);
  expect(send_symbol(US, 1, 10 | (1 << 20), tones) == GMB_VEC_SYM_PASS, "reference passes", 1);
  expect(send_symbol(US, 1, 10, tones) == GMB_VEC_SYM_MEMBER, "member completes", 1);
  receive_symbol(US, 0, 10, 128, -1, 0, 0, &clamps);
  receive_symbol(US, 0, 10, tones, 0x3, 0, 255, &clamps);
  receive_symbol(US, 0, 10, tones, -1, 0, 0, &clamps);
  receive_symbol(US, 1, 10 | (1 << 20), tones, -1, 0, 0, &clamps);
  receive_symbol(US, 1, 10, tones, 0x3, 0, 255, &clamps);
  expect(send_symbol(US, 1, 9, tones) == GMB_VEC_SYM_LATE, "older than the last closed", 1);
  receive_symbol(US, 1, 9, tones, -1, 0, 0, &clamps);


  /* Time-out closes a set, its late member passes */
  expect(send_symbol(US, 0, 11, tones) == GMB_VEC_SYM_MEMBER, "member", 0);
  cycle += 3000;
  {
    int saved_re[TONES];
    int saved_im[TONES];
    memcpy(saved_re, symbol_re[1], sizeof saved_re);
    memcpy(saved_im, symbol_im[1], sizeof saved_im);
    memset(symbol_re[1], 0, sizeof symbol_re[1]);
    memset(symbol_im[1], 0, sizeof symbol_im[1]);
    expect(receive_symbol(US, 0, 11, tones, 0x3, 0, 255, &clamps) == 0, "timed-out set", 0);
    memcpy(symbol_re[1], saved_re, sizeof saved_re);
    memcpy(symbol_im[1], saved_im, sizeof saved_im);
  }
  expect(send_symbol(US, 1, 11, tones) == GMB_VEC_SYM_LATE, "member after the time-out", 1);
  receive_symbol(US, 1, 11, tones, -1, 0, 0, &clamps);

  /* A complete set that has not left does not make older indexes late */
  expect(send_symbol(US, 0, 14, tones) == GMB_VEC_SYM_MEMBER, "member", 0);
  expect(send_symbol(US, 1, 14, tones) == GMB_VEC_SYM_MEMBER, "completes", 1);
  expect(send_symbol(US, 0, 13, tones) == GMB_VEC_SYM_MEMBER, "older set behind a complete one", 0);
  expect(send_symbol(US, 1, 13, tones) == GMB_VEC_SYM_MEMBER, "older set completes", 1);
  receive_symbol(US, 0, 14, tones, 0x3, 0, 255, &clamps);
  receive_symbol(US, 1, 14, tones, 0x3, 0, 255, &clamps);
  receive_symbol(US, 0, 13, tones, 0x3, 0, 255, &clamps);
  receive_symbol(US, 1, 13, tones, 0x3, 0, 255, &clamps);
  expect(send_symbol(US, 0, 12, tones) == GMB_VEC_SYM_LATE, "older than a set that left", 0);
  receive_symbol(US, 0, 12, tones, -1, 0, 0, &clamps);
  expect(gmb_vec_m_counter(0x0464) == 1, "MISSING of line 1", gmb_vec_m_counter(0x0464));
  expect(gmb_vec_m_counter(0x0470) == 2, "LATE of line 0", gmb_vec_m_counter(0x0470));
  expect(gmb_vec_m_counter(0x0474) == 2, "LATE of line 1", gmb_vec_m_counter(0x0474));
  expect(gmb_vec_m_counter(0x0480) == 1, "SIZE of line 0", gmb_vec_m_counter(0x0480));
  cycle += 200;
  apb_read_check(0x0004, (1 << 1) | (1 << 4) | (1 << 5) | (1 << 8), 0, "IRQ_STATUS events");
  apb_write(0x0008, 1 << 1, 0);
  expect(gmb_vec_m_irq(cycle) == 1, "irq follows status and enable", 0);
  apb_write(0x0004, 1 << 1, 0);
  cycle += 200;
  expect(gmb_vec_m_irq(cycle) == 0, "irq drops after W1C", 0);
  printf("membership: late, size, missing and time-out\n");
}

/* Flush drops the stored symbols and forgets the sets */
static void test_flush(void) {
  int tones = 256;
  int clamps = 0;
  int line;
  int out_line, out_tuser, out_tones;
  gmb_vec_m_reset(cycle);
  cycle += 3;
  clear_all(US);
  setup_direction(US, 9, 0x3, 0, 0, 255);
  cycle += 100;
  for (line = 0; line < LINES; line++) random_symbol(US, line, tones);
  expect(send_symbol(US, 0, 20, tones) == GMB_VEC_SYM_MEMBER, "member before the flush", 0);
  expect(send_symbol(US, 2, 20, tones) == GMB_VEC_SYM_PASS, "pass before the flush", 2);
  apb_write(0x0400, 1, 0);
  apb_write(0x0400, 1, 0);
  cycle += 10;
  expect(gmb_vec_m_event(GMB_VEC_EV_FLUSH_DONE, US, cycle) == 0, "flush done", 0);
  expect(gmb_vec_m_counter(0x04B0) == 2, "FLUSH_DROP", gmb_vec_m_counter(0x04B0));
  expect(gmb_vec_m_out_begin(US, cycle, &out_line, &out_tuser, &out_tones) == GMB_VEC_OUT_NONE,
         "nothing left after the flush", 0);
  expect(send_symbol(US, 0, 20, tones) == GMB_VEC_SYM_MEMBER, "a new set after the flush", 0);
  expect(send_symbol(US, 1, 20, tones) == GMB_VEC_SYM_MEMBER, "completes after the flush", 1);
  expect(receive_symbol(US, 0, 20, tones, 0x3, 0, 255, &clamps) == 0, "output after flush", 0);
  expect(receive_symbol(US, 1, 20, tones, 0x3, 0, 255, &clamps) == 0, "output after flush", 1);
  cycle += 200;
  apb_read_check(0x000C, (1 << 4) | (1 << 6), 0, "FLUSH_DONE raised");

  /* The symbol being sent finishes and no other may start before the drop */
  expect(send_symbol(US, 0, 21, tones) == GMB_VEC_SYM_MEMBER, "member", 0);
  expect(send_symbol(US, 1, 21, tones) == GMB_VEC_SYM_MEMBER, "member", 1);
  {
    long long first = cycle;
    int tone;
    expect(gmb_vec_m_out_begin(US, cycle, &out_line, &out_tuser, &out_tones) == GMB_VEC_OUT_OK,
           "first member leaves", 0);
    apb_write(0x0400, 1, 0);
    for (tone = 0; tone < tones; tone++) {
      int clamped;
      reference_tone(US, 0, tone, 0x3, 0, 255, &seen_re[tone], &seen_im[tone], &clamped);
    }
    cycle += 2 * tones;
    expect(end_symbol(US, first, cycle) == 0,
           "member being sent finishes", 0);
    expect(gmb_vec_m_out_begin(US, cycle + 1, &out_line, &out_tuser, &out_tones) ==
               GMB_VEC_OUT_NONE,
           "no symbol starts after FLUSH", 1);
    complaints_expected++;
    expect(gmb_vec_m_checks() == complaints_expected, "the model reports the early start", 1);
    cycle += 10;
    expect(gmb_vec_m_event(GMB_VEC_EV_FLUSH_DONE, US, cycle) == 0, "second flush done", 0);
    expect(gmb_vec_m_counter(0x04B0) == 3, "FLUSH_DROP after the second flush",
           gmb_vec_m_counter(0x04B0));
  }

  /* With the output idle, a symbol first shown after the write is a fault too */
  expect(send_symbol(US, 2, 22, tones) == GMB_VEC_SYM_PASS, "pass", 2);
  expect(send_symbol(US, 2, 23, tones) == GMB_VEC_SYM_PASS, "pass", 2);
  cycle += 100;
  apb_write(0x0400, 1, 0);
  expect(gmb_vec_m_out_begin(US, cycle, &out_line, &out_tuser, &out_tones) == GMB_VEC_OUT_NONE,
         "no symbol starts after FLUSH from an idle output", 2);
  complaints_expected++;
  expect(gmb_vec_m_checks() == complaints_expected, "the model reports the start", 2);
  cycle += 10;
  expect(gmb_vec_m_event(GMB_VEC_EV_FLUSH_DONE, US, cycle) == 0, "third flush done", 0);
  expect(gmb_vec_m_counter(0x04B0) == 5, "both stored symbols counted", gmb_vec_m_counter(0x04B0));

  /* A symbol shown in the cycle of the write goes on, and only the other is dropped */
  expect(send_symbol(US, 2, 24, tones) == GMB_VEC_SYM_PASS, "pass", 2);
  expect(send_symbol(US, 2, 25, tones) == GMB_VEC_SYM_PASS, "pass", 2);
  cycle += 100;
  {
    int prdata, pslverr;
    expect(gmb_vec_m_apb(cycle - 1, cycle, 1, 0x0400, 1, 0xF, 0, 0, &prdata, &pslverr) == 0,
           "flush write", 0);
  }
  expect(receive_symbol(US, 2, 24, tones, -1, 0, 0, &clamps) == 0, "shown with the write", 2);
  cycle += 10;
  expect(gmb_vec_m_event(GMB_VEC_EV_FLUSH_DONE, US, cycle) == 0, "fourth flush done", 0);
  expect(gmb_vec_m_counter(0x04B0) == 6, "one stored symbol counted", gmb_vec_m_counter(0x04B0));
  printf("flush: stored symbols dropped and counted, sets forgotten\n");
}

/* A flush that drops the first member of a set the matrix may have taken */
static void test_flush_taken(void) {
  int tones = 256;
  int clamps = 0;
  int line;
  int round;
  for (round = 0; round < 3; round++) {
    int prdata, pslverr;
    gmb_vec_m_reset(cycle);
    cycle += 3;
    clear_all(DS);
    setup_direction(DS, 9, 0x3, 0x3, 0, 255);
    apb_write(0x081C, 4, 0);
    cycle += 100;
    for (line = 0; line < LINES; line++) random_symbol(DS, line, tones);
    expect(send_symbol(DS, 0, 30, tones) == GMB_VEC_SYM_MEMBER, "member", 0);
    expect(send_symbol(DS, 1, 30, tones) == GMB_VEC_SYM_MEMBER, "member", 1);
    cycle += 40;
    apb_write(0x0800, 1, 0);
    cycle += 10;
    expect(gmb_vec_m_event(GMB_VEC_EV_FLUSH_DONE, DS, cycle) == 0, "flush done", round);
    expect(gmb_vec_m_counter(0x08B0) == 2, "both members dropped", gmb_vec_m_counter(0x08B0));
    if (round == 0) {
      /* The set left: index 30, phase 2, and a later set steps on from it */
      apb_read_check(0x0820, 30, 0, "SYNC_INDEX of the taken set");
      expect(gmb_vec_m_apb(cycle, cycle + 1, 0, 0x0824, 0, 0, 0, 0, &prdata, &pslverr) == 2,
             "the settled outcome refuses the other phase", round);
      cycle += 2;
      apb_read_check(0x0824, 2, 0, "SYNC_PHASE of the taken set");
    } else if (round == 1) {
      apb_read_check(0x0820, 0, 0, "SYNC_INDEX of the set not taken");
      expect(gmb_vec_m_apb(cycle, cycle + 1, 0, 0x0820, 0, 0, 30, 0, &prdata, &pslverr) == 2,
             "the settled outcome refuses the other index", round);
      cycle += 2;
    } else {
      /* Sync set 32 leaves with the same count either way */
      int count;
      int complete;
      expect(send_symbol(DS, 0, 32, tones) == GMB_VEC_SYM_MEMBER, "member", 0);
      expect(send_symbol(DS, 1, 32, tones) == GMB_VEC_SYM_MEMBER, "member", 1);
      receive_symbol(DS, 0, 32, tones, 0x3, 0, 255, &clamps);
      receive_symbol(DS, 1, 32, tones, 0x3, 0, 255, &clamps);
      expect(gmb_vec_m_sync_sets(DS, &count, &complete) == 1 && count == 8, "sync count 8",
             count);
      apb_read_check(0x0820, 32, 0, "SYNC_INDEX after a later set");
      apb_read_check(0x0824, 0, 0, "SYNC_PHASE after a later set");
    }
  }
  printf("flush of a set that may have left: both outcomes until a read tells them apart\n");
}

/* The input stalls from the second cycle after the write until the drop, so a symbol that
   arrives later shows the drop before the testbench reports it */
static void test_flush_input(void) {
  int tones = 256;
  int clamps = 0;
  long long write;
  int verdict;
  gmb_vec_m_reset(cycle);
  cycle += 3;
  clear_all(US);
  setup_direction(US, 9, 0x3, 0, 0, 255);
  cycle += 100;
  random_symbol(US, 2, tones);

  /* Stored, then one begun in the cycle after the write whose rest follows the stall */
  expect(send_symbol(US, 2, 60, tones) == GMB_VEC_SYM_PASS, "stored before the flush", 2);
  apb_write(0x0400, 1, 0);
  write = cycle - 1;
  cycle = write + 2 * tones;
  verdict = gmb_vec_m_in_symbol(US, write + 1, cycle, 2, 61, tones, symbol_re[2], symbol_im[2]);
  expect(verdict == GMB_VEC_SYM_FLUSHED, "a symbol begun before the stall is dropped", verdict);
  expect(gmb_vec_m_counter(0x04B0) == 2, "stored and arriving counted", gmb_vec_m_counter(0x04B0));
  cycle += 3;
  expect(send_symbol(US, 2, 62, tones) == GMB_VEC_SYM_PASS, "a symbol after the drop", 2);
  expect(gmb_vec_m_event(GMB_VEC_EV_FLUSH_DONE, US, cycle) == 0, "FLUSH_DONE reported late", 0);
  expect(receive_symbol(US, 2, 62, tones, -1, 0, 0, &clamps) == 0, "it is sent", 2);

  /* Nothing stored: a symbol begun two cycles after the write came after the drop */
  apb_write(0x0400, 1, 0);
  write = cycle - 1;
  cycle = write + 2;
  expect(send_symbol(US, 2, 63, tones) == GMB_VEC_SYM_PASS, "first tone after the stall", 2);
  expect(receive_symbol(US, 2, 63, tones, -1, 0, 0, &clamps) == 0, "sent before FLUSH_DONE", 2);
  expect(gmb_vec_m_event(GMB_VEC_EV_FLUSH_DONE, US, cycle) == 0, "FLUSH_DONE reported late", 1);
  expect(gmb_vec_m_counter(0x04B0) == 2, "nothing more counted", gmb_vec_m_counter(0x04B0));
  printf("flush: the drop is known from the input stall\n");
}

/* Line 0 holds two members of two open sets and fills its area, and the next line 0 symbol
   stalls. The stall closes the head's set and, while it goes on, the next head's set too. */
static int stall_head_round(int stall, int stall_cycles) {
  int tones = 4096;
  int clamps = 0;
  int line;
  int out_line, out_tuser, out_tones;
  long long stall_cycle;
  gmb_vec_m_reset(cycle);
  cycle += 3;
  clear_all(US);
  setup_direction(US, 13, 0x3, 0, 0, 4095);
  cycle += 100;
  for (line = 0; line < LINES; line++) random_symbol(US, line, tones);
  expect(send_symbol(US, 0, 40, tones) == GMB_VEC_SYM_MEMBER, "member", 0);
  expect(send_symbol(US, 0, 41, tones) == GMB_VEC_SYM_MEMBER, "member of the next set", 0);
  stall_cycle = cycle;
  if (stall) {
    expect(gmb_vec_m_in_stall(US, stall_cycle, 0, 42, stall_cycle, 0, 0, 0) == 1,
           "the stall closes the head's set", 0);
    if (stall_cycles > 0) gmb_vec_m_in_stall_end(US, stall_cycle + stall_cycles);
  }
  cycle = stall_cycle + 40;
  if (stall) {
    expect(receive_symbol(US, 0, 40, tones, -1, 0, 0, &clamps) == 0, "head member sent", 0);
  } else {
    /* Without a stall the head's set is still open and leaves early */
    long long first = cycle;
    int tone;
    expect(gmb_vec_m_out_begin(US, cycle, &out_line, &out_tuser, &out_tones) == GMB_VEC_OUT_EARLY,
           "early head", 0);
    for (tone = 0; tone < tones; tone++) {
      seen_re[tone] = symbol_re[0][tone];
      seen_im[tone] = symbol_im[0][tone];
    }
    cycle += 2 * tones;
    expect(end_symbol(US, first, cycle) == 0, "early head sent", 0);
    cycle += 1;
  }
  return gmb_vec_m_out_begin(US, cycle, &out_line, &out_tuser, &out_tones);
}

static void test_stall_head(void) {
  expect(stall_head_round(1, 0) == GMB_VEC_OUT_OK, "a stall that goes on closes the next set",
         0);
  expect(gmb_vec_m_counter(0x0464) == 2, "MISSING of line 1 for both sets",
         gmb_vec_m_counter(0x0464));
  expect(stall_head_round(1, 1) == GMB_VEC_OUT_OK, "a stall of one cycle may close it", 0);
  expect(stall_head_round(0, 0) == GMB_VEC_OUT_EARLY, "no stall leaves it open", 0);
  printf("stall: each new head is judged against a stall that goes on\n");
}

/* Storage: a member holds its area until the last member of its set is read */
static int storage_round(long long stall_offset, int out_sent, long long last_shown_offset) {
  int tones = 4096;
  int clamps = 0;
  int line;
  int out_line, out_tuser, out_tones;
  long long shown;
  int verdict;
  gmb_vec_m_reset(cycle);
  cycle += 3;
  clear_all(US);
  setup_direction(US, 13, 0x3, 0, 0, 4095);
  cycle += 100;
  for (line = 0; line < LINES; line++) random_symbol(US, line, tones);
  expect(send_symbol(US, 0, 40, tones) == GMB_VEC_SYM_MEMBER, "member", 0);
  expect(send_symbol(US, 1, 40, tones) == GMB_VEC_SYM_MEMBER, "member", 1);
  expect(send_symbol(US, 0, 41, tones) == GMB_VEC_SYM_MEMBER, "member of an open set", 0);
  receive_symbol(US, 0, 40, tones, 0x3, 0, 4095, &clamps);
  shown = cycle;
  expect(gmb_vec_m_out_begin(US, shown, &out_line, &out_tuser, &out_tones) == GMB_VEC_OUT_OK,
         "last member of set 40 begins", 1);
  verdict = gmb_vec_m_in_stall(US, shown + stall_offset, 0, 42, shown + stall_offset, 0, out_sent,
                               last_shown_offset ? shown + last_shown_offset : 0);
  cycle = shown + 2 * tones + 100;
  return verdict;
}

static void test_storage(void) {
  /* Line 0 holds set 40's member and set 41's: its area is full while line 1 is read */
  expect(storage_round(100, 40, 0) == 1, "a read member still holds its area", 0);
  expect(gmb_vec_m_counter(0x0464) == 1, "MISSING of line 1 at the stall closure",
         gmb_vec_m_counter(0x0464));

  /* The tone 12 places before the last has been sent: the area may be back */
  expect(storage_round(8000, 4090, 0) == 2, "give-back may have happened", 0);

  /* The last tone was shown long enough ago: the area is surely back */
  expect(storage_round(8200, 4096, 8180) == 0, "area given back", 0);
  printf("storage: members hold their area until the last member of their set is read\n");
}

/* A sync set that leaves while the update runs is skipped */
static void test_skip(void) {
  int tones = 256;
  int clamps = 0;
  int seq;
  int line;
  gmb_vec_m_reset(cycle);
  cycle += 3;
  clear_all(US);
  setup_direction(US, 9, 0x3, 0x3, 0, 255);
  apb_write(0x041C, 1, 0);
  cycle += 100;
  for (seq = 1; seq <= 3; seq++) {
    for (line = 0; line < 2; line++) {
      random_symbol(US, line, tones);
      send_symbol(US, line, seq, tones);
    }
    for (line = 0; line < 2; line++)
      expect(receive_symbol(US, line, seq, tones, 0x3, 0, 255, &clamps) == 0, "sync outputs", seq);
    if (seq == 2) {
      cycle += 50;
      expect(gmb_vec_m_event(GMB_VEC_EV_UPDATE_DONE, US, cycle) == 0, "update done", seq);
    }
  }
  expect(gmb_vec_m_counter(0x0028) == 1, "US_SYNC_SKIP", gmb_vec_m_counter(0x0028));
  expect(gmb_vec_m_counter(0x002C) == 1, "US_SYNC_DONE", gmb_vec_m_counter(0x002C));
  expect(gmb_vec_m_event(GMB_VEC_EV_UPDATE_DONE, US, cycle + 10) == 0, "second update done", 3);
  printf("skip: a sync set during the update is counted and makes no update\n");
}

int main(int argc, char **argv) {
  (void)argc;
  (void)argv;
  pace_offsets();
  test_reciprocal();
  test_registers();
  test_matrix(US);
  test_matrix(DS);
  test_sync(US);
  test_sync(DS);
  test_clears(US);
  test_clears(DS);
  test_reports();
  test_upstream_update();
  test_membership();
  test_flush();
  test_flush_taken();
  test_flush_input();
  test_storage();
  test_stall_head();
  test_skip();
  printf("%d checks, %d failed, %d model complaints (%d provoked)\n", checks, failures,
         gmb_vec_m_checks(), complaints_expected);
  if (failures == 0 && gmb_vec_m_checks() == complaints_expected) {
    printf("VEC SELFTEST PASSED\n");
    return 0;
  }
  printf("VEC SELFTEST FAILED\n");
  return 1;
}
