/* Pilot tracker reference model, pilot line and closed-loop runner */

#ifndef GMB_TRK_MODEL_H
#define GMB_TRK_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define GMB_TRK_LINES_MAX 4
#define GMB_TRK_PILOTS 2
#define GMB_TRK_WORDS 64

/* Tag bits passed to gmb_trk_sample */
#define GMB_TRK_TAG_PERIOD_START (1 << 0)
#define GMB_TRK_TAG_KEEP (1 << 1)
#define GMB_TRK_TAG_FIRST_KEPT (1 << 2)
#define GMB_TRK_TAG_LAST_KEPT (1 << 3)
#define GMB_TRK_TAG_EV_SLIP (1 << 4)
#define GMB_TRK_TAG_EV_STUFF (1 << 5)
#define GMB_TRK_TAG_EV_STUFF_REFUSED (1 << 6)
#define GMB_TRK_TAG_EV_OFFSET (1 << 7)
#define GMB_TRK_TAG_EV_BANK (1 << 8)
#define GMB_TRK_TAG_EV_FRAME (1 << 9)

/* Outputs of one sample, returned by gmb_trk_sample */
#define GMB_TRK_OUT_UPDATE (1 << 0)
#define GMB_TRK_OUT_SLIP (1 << 1)
#define GMB_TRK_OUT_STUFF (1 << 2)
#define GMB_TRK_OUT_LOCK (1 << 3)
#define GMB_TRK_OUT_LOCK_LOST (1 << 4)

/* Register words */
enum {
  GMB_TRK_REG_PILOT0 = 0,
  GMB_TRK_REG_PILOT1 = 1,
  GMB_TRK_REG_GEAR = 2,
  GMB_TRK_REG_MIX = 3,
  GMB_TRK_REG_KA = 4,
  GMB_TRK_REG_KP_WIDE = 5,
  GMB_TRK_REG_KI_WIDE = 6,
  GMB_TRK_REG_KP_NARROW = 7,
  GMB_TRK_REG_KI_NARROW = 8,
  GMB_TRK_REG_LOCK = 9,
  GMB_TRK_REG_LOCK_THRESH = 10,
  GMB_TRK_REG_LOSS_THRESH = 11,
  GMB_TRK_REG_VCXO_START = 12,
  GMB_TRK_REG_CAPTURE = 13,
  GMB_TRK_REG_STATUS = 16,
  GMB_TRK_REG_TIMING = 17,
  GMB_TRK_REG_FREQ = 18,
  GMB_TRK_REG_WORD = 19,
  GMB_TRK_REG_SLOPE = 20,
  GMB_TRK_REG_PHASE0 = 21,
  GMB_TRK_REG_ERROR0 = 23,
  GMB_TRK_REG_SYMBOLS = 25,
  GMB_TRK_REG_COS0 = 32,
  GMB_TRK_REG_RECIP0 = 40,
  GMB_TRK_REG_BIN0_RE = 44
};

/* Arithmetic pieces, also used by the NumPy check */
void gmb_trk_coef(int log2n, int k, long long *cos36, long long *sin36);
long long gmb_trk_recip(int k);
void gmb_trk_bins(int log2n, int k, const int *samples, long long *re, long long *im);
long long gmb_trk_state_peak(void);
int gmb_trk_phase(long long re, long long im);

/* Tracker, fed in the order the block sees its inputs */
void gmb_trk_init(int num_lines);
void gmb_trk_config(int line, int enable, int track);
void gmb_trk_frame(int line, int log2n);
int gmb_trk_write(int line, int word, int value);
int gmb_trk_read(int line, int word, int *err);
int gmb_trk_sample(int line, int log2n, int pos, int flags, int seq, int gen, int epoch,
                   int value);
int gmb_trk_word(int line);
int gmb_trk_slope(int line);
int gmb_trk_timing(int line);
int gmb_trk_symbols(int line);
int gmb_trk_gear(int line);
int gmb_trk_open(int line);
int gmb_trk_errors(void);

/* Loop gains from the specification's formulas for a frame of N + CE */
void gmb_trk_gains(int line, int log2n, int ce);

/* Pilot line: pilots and noise sampled by a clock that the VCXO word pulls.
   Times are in transmitter samples. */
void gmb_trk_line_config(int line, int log2n, int ce, double offset_ppm, double snr_db,
                         int seed);
void gmb_trk_line_pilot(int line, int pilot, int k, double amplitude, double phase);
void gmb_trk_line_word(int line, int word);
int gmb_trk_line_next(int line);
double gmb_trk_line_time(int line);

/* Lock figure against the true window position, fed at every last kept
   sample after the tracker has taken it. moves counts the slips less the
   stuffs applied up to this symbol. */
void gmb_trk_meter_reset(int line);
void gmb_trk_meter_symbol(int line, double first_time, double last_time, int moves);
void gmb_trk_meter_result(int line, int *lock_symbols, int *count, double *rms_error,
                          double *mean_error, int *lost);

/* Closed loop on the model alone, in the framer's timing rules. Returns 0
   when both targets are met. */
int gmb_trk_lock_run(int log2n, int ce, double offset_ppm, double snr_db, int seed, int symbols,
                     int *lock_symbols, double *rms_error, double *mean_error);

#ifdef __cplusplus
}
#endif

#endif
