/* Internal state and arithmetic of the reference model */

#ifndef GMB_MODEL_INT_H
#define GMB_MODEL_INT_H

#include <stdint.h>
#include <stdio.h>

#include "../../sw/gmb_regs.h"
#include "gmb_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Build-independent sizes */
#define GMB_TONES_MAX (GMB_M_N_MAX / 2)
#define GMB_LOAD_WORDS_MAX (GMB_M_N_MAX / 16)
#define GMB_REF_WORDS_MAX (GMB_M_N_MAX / 2)
#define GMB_SEQ_MASK 0xFFFF
#define GMB_GEN_MASK 0xF
#define GMB_EPOCH_MASK 0xF
#define GMB_TAG_MASK 0x1FFFFF
#define GMB_TAG_REF (1 << 20)
#define GMB_DESC_DEPTH 8
#define GMB_UNKNOWN INT32_MIN
#define GMB_PI 3.14159265358979323846

/* Zeroed allocation that also compiles as C++, since one simulator builds C sources that way */
#define GMB_ALLOC(type, count) ((type *)calloc((size_t)(count), sizeof(type)))

/* AFE beats of a line after a bank switch applied during which the block may
   still show BANK_PENDING, because the switch has not yet left the TEQ. The
   specification bounds only the input FIFO (32 cycles), so we allow about five
   times that at the contracted rate. */
#define GMB_BANK_SETTLE_BEATS 16

/* Register fields not named by the register header */
#define GMB_CTRL_ALL_MASK 0x7u
#define GMB_FRAME_ALL_MASK (GMB_FRAME_LOG2N_MASK | GMB_FRAME_CE_MASK)
#define GMB_FCOEF_WORD1_USED 0x3FFFFFFFu

/* FEQ coefficient and accumulator storage */
#define GMB_COEF_GUARD_BITS 16
#define GMB_COEF_EXT_WIDTH 34
#define GMB_COEF_EXP_MAX 63
#define GMB_EPOWER_MAX ((INT64_C(1) << 48) - 1)
#define GMB_TRAIN_SUM_WIDTH 39

/* Stored coefficient: extended mantissas with guard bits, and the right shift */
typedef struct {
  int64_t re;
  int64_t im;
  int exp;
} gmb_coef_t;

/* Accumulator entry as last written: training sums (a = Sr, b = Si) or error power (a = P) */
enum { GMB_ACC_SUMS, GMB_ACC_POWER };

typedef struct {
  int64_t a;
  int64_t b;
  int kind;
} gmb_acc_t;

/* Interrupt bits, numbered as the register header numbers them */
#define GMB_IRQ_SYM_DROP GMB_LINE_IRQ_SYM_DROP_SHIFT
#define GMB_IRQ_STUFF_REFUSED GMB_LINE_IRQ_STUFF_REFUSED_SHIFT
#define GMB_IRQ_BANK_SWITCHED GMB_LINE_IRQ_BANK_SWITCHED_SHIFT
#define GMB_IRQ_LOAD_SWAPPED GMB_LINE_IRQ_LOAD_SWAPPED_SHIFT
#define GMB_IRQ_FRAME_APPLIED GMB_LINE_IRQ_FRAME_APPLIED_SHIFT
#define GMB_IRQ_OFFSET_APPLIED GMB_LINE_IRQ_OFFSET_APPLIED_SHIFT
#define GMB_IRQ_REF_SENT GMB_LINE_IRQ_REF_SENT_SHIFT
#define GMB_IRQ_TRAIN_DONE GMB_LINE_IRQ_TRAIN_DONE_SHIFT
#define GMB_IRQ_EPOWER_DONE GMB_LINE_IRQ_EPOWER_DONE_SHIFT
#define GMB_IRQ_COR_DONE GMB_LINE_IRQ_COR_DONE_SHIFT
#define GMB_IRQ_TRK_LOCK GMB_LINE_IRQ_LOCK_SHIFT
#define GMB_IRQ_TRK_LOCK_LOST GMB_LINE_IRQ_LOCK_LOST_SHIFT
#define GMB_IRQ_SLV_DONE GMB_LINE_IRQ_SLV_DONE_SHIFT
#define GMB_IRQ_SLV_FAILED GMB_LINE_IRQ_SLV_FAILED_SHIFT
#define GMB_IRQ_TSEQ_DONE GMB_LINE_IRQ_TSEQ_DONE_SHIFT
#define GMB_IRQ_TSEQ_FAILED GMB_LINE_IRQ_TSEQ_FAILED_SHIFT
#define GMB_IRQ_LINE_BITS 32

#define GMB_TRK_WINDOW_BYTES (GMB_TRK_WORDS * 4u)

#define GMB_GIRQ_AFE_OVERRUN GMB_GLOBAL_IRQ_AFE_OVERRUN_SHIFT
#define GMB_GIRQ_DESC_SKIPPED GMB_GLOBAL_IRQ_DESC_SKIPPED_SHIFT
#define GMB_GIRQ_SYM_UNMATCHED GMB_GLOBAL_IRQ_SYM_UNMATCHED_SHIFT
#define GMB_GIRQ_SYM_SHORT GMB_GLOBAL_IRQ_SYM_SHORT_SHIFT
#define GMB_GIRQ_SYM_LONG GMB_GLOBAL_IRQ_SYM_LONG_SHIFT
#define GMB_GIRQ_REC_MISSING GMB_GLOBAL_IRQ_REC_MISSING_SHIFT
#define GMB_GIRQ_BITS 32

enum { GMB_BIT_CLEAR, GMB_BIT_SET, GMB_BIT_UNKNOWN };

/* One status bit as far as the model knows it */
typedef struct {
  int state;
  int clears;
} gmb_irq_bit_t;

/* Expected symbol on the FFT-out stream */
typedef struct gmb_sym {
  int line;
  int ref;
  int gen;
  int seq;
  int log2n;
  int epoch;
  int kept;
  int committed;
  int optional;
  int strict;
  int drop_stamp;
  uint32_t slope;
  int slope_known;
  int *samples;
  double *exact;
  struct gmb_sym *next;
} gmb_sym_t;

/* Per-line register file, tables and framer state */
typedef struct {
  /* registers */
  uint32_t ctrl;
  uint32_t frame;
  uint32_t teq_shift;
  uint32_t slope;
  uint32_t vcxo;
  uint32_t load_swap;
  uint32_t irq_enable;
  gmb_irq_bit_t irq[GMB_IRQ_LINE_BITS];
  uint32_t feq_adapt;
  uint32_t feq_epower;
  uint32_t feq_train;
  uint32_t feq_scale;
  uint32_t cor_cfg0;
  uint32_t cor_cfg1;

  /* tables */
  int teq_tap[2][GMB_M_TEQ_TAPS];
  int gain[16];
  uint32_t load[2][GMB_LOAD_WORDS_MAX];
  uint8_t load_known[2][GMB_LOAD_WORDS_MAX];
  uint32_t ref[GMB_REF_WORDS_MAX];
  uint8_t ref_known[GMB_REF_WORDS_MAX];
  gmb_coef_t coef[GMB_TONES_MAX];
  uint8_t coef_known[GMB_TONES_MAX];
  gmb_acc_t acc[GMB_TONES_MAX];
  uint8_t acc_known[GMB_TONES_MAX];

  /* value before the latest FEQ write, which a read may still see until the next quiescent point */
  gmb_coef_t coef_prev[GMB_TONES_MAX];
  uint8_t coef_prev_known[GMB_TONES_MAX];
  uint8_t coef_recent[GMB_TONES_MAX];
  gmb_acc_t acc_prev[GMB_TONES_MAX];
  uint8_t acc_prev_known[GMB_TONES_MAX];
  uint8_t acc_recent[GMB_TONES_MAX];

  /* timing stage */
  int in_period;
  int pos;
  int discard;
  int log2n;
  int ce;
  int slip_pending;
  int stuff_pending;
  int offset_pending;
  int offset_value;
  int bank_pending;
  int bank_settle;
  int active_bank;
  int epoch;
  int gen;
  int seq;
  int next_seq;
  int ref_count;
  int ref_pending;
  int ref_pending_unsure;
  int ref_count_unsure;
  int period_moved;
  int period_events;
  int delay[GMB_M_TEQ_TAPS];

  /* buffer and expected stream */
  gmb_sym_t *open;
  gmb_sym_t *head;
  gmb_sym_t *tail;

  /* FEQ */
  int load_bank;
  int load_armed;
  int load_target;
  int acc_sums;
  int train_busy;
  int train_averaged;
  int train_symbols;
  int train_zero_count;
  int train_unsure;
  int epower_busy;
  int epower_symbols;
  int epower_unsure;
  int adapt_recent;

  /* timing records */
  struct {
    int gen;
    int seq;
    uint32_t slope;
    int known;
  } rec[64];
  int rec_head;
  int rec_count;

  /* counters */
  uint32_t drop_count;
  uint32_t sent_count;
  uint32_t stuff_refused_count;
  int abandoned;
  int flushed;
} gmb_line_t;

/* Skipped-check reasons, counted and printed by the final summary */
enum {
  GMB_SKIP_TIMED_READ,
  GMB_SKIP_UNKNOWN_TABLE,
  GMB_SKIP_AFE_OVERRUN,
  GMB_SKIP_TRACK_SLOPE,
  GMB_SKIP_ADAPT_COEF,
  GMB_SKIP_UNKNOWN_LOADING,
  GMB_SKIP_REFUSAL_RACE,
  GMB_SKIP_REF_WINDOW,
  GMB_SKIP_DROP_OPEN,
  GMB_SKIP_FEQ_RACE,
  GMB_SKIP_COR_TIMING,
  GMB_SKIP_SLV_UNKNOWN,
  GMB_SKIP_REASONS
};

/* Whole model */
typedef struct {
  int num_lines;
  int log2n_max;
  int samples_per_beat;
  int quiescent;
  int verbose_left;

  uint32_t scratch;
  uint32_t girq_enable;
  gmb_irq_bit_t girq[GMB_GIRQ_BITS];
  uint32_t desc_skipped_count;
  uint32_t sym_unmatched_count;
  uint32_t sym_short_count;
  uint32_t sym_long_count;
  uint32_t rec_missing_count;

  uint32_t staging;
  uint32_t snapshot[2];
  int snapshot_count;

  long checks;
  long errors;
  long skipped[GMB_SKIP_REASONS];

  gmb_line_t line[GMB_M_LINES_MAX];
} gmb_model_t;

extern gmb_model_t gmb_m;

/* Fixed-point helpers shared by the units and the selftest */
int64_t gmb_rs(int64_t value, int shift);
int64_t gmb_sat(int64_t value, int width);
int gmb_sext(uint32_t value, int width);
int gmb_level(int v, int limit);
void gmb_slice(int zr, int zi, int bits, int *dr, int *di);
void gmb_rotor(int index, int *c, int *s);
int gmb_rotor_index(int tone, uint32_t slope);
void gmb_feq_tone(int yr, int yi, int cr, int ci, int e, int g, uint32_t slope, int tone,
                  int bits, int *zr, int *zi, int *er, int *ei);
int gmb_constellation(int bits, int *xs, int *ys);
int gmb_teq_out(const int *taps, const int *delay_newest_first, int shift, double *exact);
int gmb_bitlen(uint64_t value);
void gmb_lms_update(gmb_coef_t *coef, int er, int ei, int dr, int di, int step);
int gmb_train_coef(int64_t sum_re, int64_t sum_im, int xr, int xi, int log2_symbols,
                   uint32_t scale_reg, gmb_coef_t *coef);
int gmb_train_seed(int index);

/* Model internals */
void gmb_model_error(const char *format, ...);
void gmb_model_skip(int reason);
void gmb_irq_event(gmb_irq_bit_t *bit, int stamp);
void gmb_irq_clear(gmb_irq_bit_t *bit);
int gmb_n_max(void);
int gmb_line_valid(int line);
uint32_t gmb_sat_inc(uint32_t count);

void gmb_framer_reset(void);
void gmb_framer_soft_reset(int line);
void gmb_framer_enable(int line, int enable);
void gmb_framer_ref_send(int line);
void gmb_framer_resolve(void);
int gmb_framer_final(const int *drop_count_per_line);
int gmb_framer_open_symbol(int line);

void gmb_feq_reset(void);
void gmb_feq_soft_reset(int line);
void gmb_feq_push_desc(int line, int tag, int log2n, int epoch, const gmb_sym_t *sym);
void gmb_feq_add_record(int line, int gen, int seq, uint32_t slope, int known);
int gmb_feq_final(void);
void gmb_feq_quiescent(void);
int gmb_feq_coef_busy(int line);

/* What the model expects of one APB response */
typedef struct {
  int error;      /* 0, 1, or -1 when either outcome is legal */
  uint32_t data;  /* read data */
  uint32_t known; /* bits of data the model can predict */
  int drop_range; /* DROP_COUNT: data or data + 1 */

  /* two-word entries: the low words a read may return, each with the high word it keeps */
  int choices;
  int keeps_snapshot;
  uint32_t choice[2];
  uint32_t choice_high[2];
} gmb_expect_t;

uint32_t gmb_strobe_mask(int strb);
void gmb_expect_value(gmb_expect_t *expect, uint32_t data);

void gmb_train_reset(void);
void gmb_train_soft_reset(int line);
void gmb_train_sample(int line, int period_start);
int gmb_train_register(int line, uint32_t offset, int write, uint32_t wdata, int strb,
                       uint32_t seen, int pslverr_seen, gmb_expect_t *expect);
int gmb_slv_in_flight(int line);
int gmb_tseq_busy(int line);
int gmb_train_holds(int line);
uint32_t gmb_train_irq_unknown(int line);

void gmb_track_reset(void);
void gmb_track_soft_reset(int line);
void gmb_track_ctrl(int line, uint32_t old_ctrl, uint32_t new_ctrl);
void gmb_track_frame(int line, int log2n);
uint32_t gmb_track_record_slope(int line, uint32_t register_slope, int *known);
void gmb_track_period_started(int line, int events);
void gmb_track_sample(int line, int flags, int pos, int log2n, int seq, int gen, int epoch,
                      int value);
void gmb_track_access(int line, int word, int write, uint32_t wdata, int *error, uint32_t *data,
                      uint32_t *known);
int gmb_track_errors(void);

/* FFT in double precision, unitary scale, all N bins */
void gmb_fft_double(int log2n, const double *in_re, const double *in_im, double *out_re,
                    double *out_im, int inverse);

#ifdef __cplusplus
}
#endif

#endif
