/* Gambrel-EQ reference model and neighbour models, called from the testbench over DPI-C */

#ifndef GMB_MODEL_H
#define GMB_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Arrays are plain pointers to fixed-size SystemVerilog unpacked arrays
 * (for example "input int taps[32]" or "input int drops[4]"), which both
 * simulators pass as a C pointer to the first element. Open arrays are not
 * used.
 */

#define GMB_M_LINES_MAX 4
#define GMB_M_TEQ_TAPS 32
#define GMB_M_LOG2N_MIN 9
#define GMB_M_LOG2N_MAX 14
#define GMB_M_N_MAX (1 << GMB_M_LOG2N_MAX)

/* Build and reset */
void gmb_m_init(int num_lines, int log2n_max, int samples_per_beat);
void gmb_m_reset(void);

/* Tells the model that every stream has drained and no request is in
   flight, so counters and event-driven status bits can be checked */
void gmb_m_quiescent(int yes);

/* APB, at the completion of every transfer in order. Returns 0 when the
   response matches, else 1 after printing the reason. */
int gmb_m_apb(int write, int addr, int wdata, int strb, int prdata_seen, int pslverr_seen);

/* Block ports, every transfer in order */
void gmb_m_afe_beat(int line, int s0, int s1);
int gmb_m_period_left(int line);
int gmb_m_fft_out_beat(int line, int tuser, int d0, int d1, int last);
void gmb_m_fft_ret_wait(int line, int tuser);
void gmb_m_fft_ret_beat(int line, int tuser, int re, int im, int last);
int gmb_m_dmp_beat(int line, int tuser, int zr, int zi, int er, int ei, int last);

/* End of test and non-vacuity count */
int gmb_m_final(const int *drop_count_per_line);
int gmb_m_checks(void);

/* Transmitter and channel per line. Symbols are numbered from 0 at
   gmb_ch_config, a new loading applies from the next symbol, and
   gmb_ch_tx_point returns the tone's bit loading, or -1 once the symbol is
   more than 64 symbols old. */
void gmb_ch_config(int line, int log2n, int ce, int loop_id, double snr_db, int seed);
void gmb_ch_set_bits(int line, int tone, int bits);
int gmb_ch_next_sample(int line);
int gmb_ch_tx_point(int line, int seq, int tone, int *re, int *im);
void gmb_ch_feq_coef(int line, int tone, const int *teq_taps, int teq_shift, int *cr, int *ci,
                     int *e);

/* Loading swap of the transmitter: bits staged per tone replace the whole
   loading from the given symbol on */
void gmb_ch_stage_bits(int line, int tone, int bits);
void gmb_ch_swap_at(int line, int symbol);

/* Constant-power transmitter, set before the first sample: each point is
   scaled by 1/sqrt(mean grid energy of its loading) and the overall scale
   stays fixed. gmb_ch_feq_coef then returns coefficients that put a tone on
   its unit-energy point times 4, whatever its loading, and gmb_ch_power_gain
   the GAIN[b] that brings it back to the grid, sqrt(E_b) x 2^14, or -1 where
   that does not fit the 18-bit gain. */
void gmb_ch_constant_power(int line, int enable);
int gmb_ch_power_gain(int bits);

/* Channel statistics: samples clipped to 16 bits so far */
int gmb_ch_clip_count(int line);

/* Periodic training source per line: one fixed 16-QAM symbol with its cyclic
   extension, repeated through a short loop, until gmb_trn_data switches it
   to random symbols from the next symbol on. gmb_trn_ref_word gives the
   reference window word that holds the fixed symbol. gmb_trn_constant sends
   one value for ever. Symbols are numbered from 0 as for the channel. */
void gmb_trn_config(int line, int log2n, int ce, int loop_id, double snr_db, int seed);
void gmb_trn_constant(int line, int log2n, int value);
void gmb_trn_data(int line, int on);
int gmb_trn_next_sample(int line);
int gmb_trn_ref_word(int line, int word);
int gmb_trn_tx_point(int line, int seq, int tone, int *re, int *im);
double gmb_trn_decision_margin(int line, int log2_symbols, int *worst_tone);

/* FFT engine: unitary DFT of N samples, tones 0 .. N/2-1 */
void gmb_fft_symbol(int log2n, const int *samples, int *re, int *im);

/* VCXO. The returned period is that of one AFE beat of the line at the
   build's largest N, in clk cycles times 2^16 (11 cycles at nominal). */
void gmb_vcxo_config(int line, double offset_ppm);
void gmb_vcxo_word(int line, int word);
int gmb_vcxo_period_q16(int line, int log2n_max, int samples_per_beat);
double gmb_vcxo_ppm(int line);

/* Tracking source per line: a DMT transmitter with `bits` on every tone and
   the point (1, 1) on two pilots, at the given bin SNR of a pilot, sampled at
   the far-end times that the line's VCXO model sets. It starts CE / 2 samples
   early, and framer symbol s is transmitter period s. gmb_trs_time gives the
   far-end time of a sample by its index since configuration, or NaN once it
   has left the history. */
void gmb_trs_config(int line, int log2n, int ce, int bits, int pilot0, int pilot1, double snr_db,
                    int seed);
int gmb_trs_next_sample(int line);
void gmb_trs_headroom(int line, int divisor);
void gmb_trs_pilot_scale(int line, int pilot, double full_scale);
int gmb_trs_active(int line);
double gmb_trs_time(int line, long long index);
int gmb_trs_tx_point(int line, int seq, int tone, int *re, int *im);
void gmb_trs_feq_coef(int line, int tone, const int *teq_taps, int teq_shift, double delay,
                      int *cr, int *ci, int *e);

/* Pilot tracker at the top level: a VCXO strobe seen at the port (returns
   0 when it matches), the lock figure of a line fed by the tracking source,
   and counts of tracker updates, requests, locks and losses of lock */
int gmb_m_vcxo(int line, int word);
void gmb_track_result(int line, int *lock_symbols, int *after_lock, double *rms_error,
                      double *mean_error, int *lost);
void gmb_track_counts(int line, int *updates, int *requests, int *locks, int *lock_losses);
double gmb_track_held_delay(int line);
void gmb_track_rtl_meter(int line, int lock_symbol, int capture_first, int capture_count,
                         int *after, double *rms_error, double *mean_error);

/* Implementation noise against a double-precision copy of the chain */
void gmb_noise_reset(void);
double gmb_noise_worst_db(int log2n);
int gmb_noise_beats(int log2n);

/* Constants of the register header by macro name (the GMB_ prefix may be
   left out). An unknown name prints an error and returns -1. A mask with bit
   31 set comes back negative, and GMB_SLOPE_VALUE_MASK is itself -1. */
int gmb_hdr(const char *name);

#ifdef __cplusplus
}
#endif

#endif
