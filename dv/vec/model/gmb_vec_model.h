/* Gambrel-VX reference model, binder channel and double-precision path, called over DPI-C */

#ifndef GMB_VEC_MODEL_H
#define GMB_VEC_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Arrays are plain pointers to fixed-size SystemVerilog unpacked arrays
 * ("input int re[4096]", "output int re[4096]"), which both simulators pass
 * as a pointer to the first element, as in the equalizer's model. Cycles are
 * longint clk counts on any one time base that never goes back.
 *
 * Every call is made in the order the testbench sees the events, each with
 * the cycle it happened in. Calls of one cycle may come in any order, except
 * that an APB access is passed before a symbol, stall or sample of the same
 * cycle, and an output begin before a report sample of the same cycle.
 *
 * Readings we had to choose where the interface specification is silent:
 * - A set that opens at cycle o closes on time-out at o + SET_TIMEOUT, with
 *   SET_TIMEOUT read live. A member whose last tone falls in that cycle is
 *   still a member.
 * - A symbol whose set is open is judged by the vectored mask the set
 *   captured, so a line that has just left VEC_MASK still joins the sets
 *   opened before, and a line that has just joined is neither a member nor
 *   counted in them. Any other symbol counts as of a vectored line by the
 *   live VEC_MASK at its first tone. A late symbol counts in LATE only, even
 *   with the wrong size, but a cut symbol always counts once in SIZE.
 * - The last closed index is the newest, in half-range order, of the sets
 *   that closed or left. A set leaves when the matrix takes its first
 *   member, which the model places 14 cycles before that member's first
 *   tone is shown, the latest the specification allows.
 * - A symbol holds its slot and area from its first tone until 3 cycles
 *   after the matrix reads its last tone, and a member until that read of
 *   the last member of its set. At the ports the read falls after the send
 *   of the tone 12 places before, and the storage is back at least 9 cycles
 *   before that last tone is shown. A line gives its area back oldest first,
 *   and slots are taken as given back either at the read or in that order.
 *   A stall can close the head's set only where that accounting surely
 *   leaves no room, and a stall where it cannot tell is remembered and
 *   accepts the closure if the design then sends the set early.
 * - An upstream sync set that closed incomplete makes no update and leaves
 *   the update unit idle. It is still counted in US_SYNC_SKIP when it leaves
 *   while an update runs. An update tone updates C_ij only for i in both the
 *   adapt and the vectored mask.
 * - The pattern, pilots, PILOT_LOG2 and SYNC_SCALE are read live, upstream
 *   when the update is formed and downstream when a sample arrives. An update
 *   or sample at a tone whose pattern byte, or upstream whose D, was never
 *   written or cleared since power-up leaves the rows it changes unknown.
 * - The STEP word of the downstream block reads DSTEP as written or as 0.
 * - A FLUSH that drops the first member of a set the matrix may have taken
 *   (the oldest symbol not shown, of a set that had closed) keeps both
 *   outcomes for the reference and the downstream sync table. A SYNC_*
 *   read that tells them apart settles them. A report sample whose verdict
 *   differs between them counts as possible in both, and leaves the rows it
 *   may change unknown.
 * - With SYNC_PERIOD at 0 every SYNC_COUNT commit is refused, since no phase
 *   is below the period.
 * - A report sample names the newest table entry of its count.
 * - Changes of one row that meet keep every acceptance order as an allowed
 *   outcome until a read or an output tells them apart. A D write that meets
 *   a running update also gives the canceller terms formed with its
 *   reciprocal. Later updates and sync errors use the model's own order of
 *   D, so a test that lets a D write or a clear meet an update must read
 *   that entry back (DIAG_D_RE) before the next sync set.
 *
 * GMB_VEC_MODEL_TRACE in the environment prints every verdict, and
 * GMB_VEC_MODEL_TRACE_TONE=k also prints each upstream update of tone k
 * (D, reciprocal, error, row before and after, other orders) and each
 * upstream output of that tone.
 */

#define GMB_VEC_LINES 4
#define GMB_VEC_TONES_MAX 4096
#define GMB_VEC_DIR_US 0
#define GMB_VEC_DIR_DS 1

/* Verdicts of gmb_vec_m_in_symbol */
#define GMB_VEC_SYM_PASS 0
#define GMB_VEC_SYM_MEMBER 1
#define GMB_VEC_SYM_LATE 2
#define GMB_VEC_SYM_SIZE 3
#define GMB_VEC_SYM_FLUSHED 4

/* Verdicts of gmb_vec_m_err_sample */
#define GMB_VEC_ERR_APPLIED 0
#define GMB_VEC_ERR_DROP_AGE 1
#define GMB_VEC_ERR_DROP_ADAPT 2
#define GMB_VEC_ERR_DROP_INCOMPLETE 3
#define GMB_VEC_ERR_DROP_BAND 4

/* Events the testbench observes and passes in */
#define GMB_VEC_EV_UPDATE_DONE 0
#define GMB_VEC_EV_CLEAR_DONE 1
#define GMB_VEC_EV_FLUSH_DONE 2
#define GMB_VEC_EV_SETTLED 3

/* Results of gmb_vec_m_out_begin */
#define GMB_VEC_OUT_NONE 0
#define GMB_VEC_OUT_OK 1
#define GMB_VEC_OUT_EARLY 2

/* Reset. cycle is the first cycle in which the ports can take a transfer. */
void gmb_vec_m_reset(long long cycle);

/* One APB transfer at its completion. setup_cycle is the setup phase and
   access_cycle the cycle with PREADY high. Returns 0 when the seen response
   is one the specification allows, else bit 0 for PSLVERR and bit 1 for
   PRDATA, after printing the reason. The expected values are the model's
   first choice, for messages. A seen value that is one of several allowed
   outcomes is adopted by the model. */
int gmb_vec_m_apb(long long setup_cycle, long long access_cycle, int write, int addr, int wdata,
                  int strb, int prdata_seen, int pslverr_seen, int *prdata_expected,
                  int *pslverr_expected);

/* One symbol taken on s_us (dir 0) or s_ds (dir 1), at its last tone.
   tones is the number of tones taken, TLAST included, which can exceed
   4,096. re and im hold the first 4,096 tones, sign-extended (16-bit parts
   downstream). tuser is the whole TUSER. Returns GMB_VEC_SYM_*. */
int gmb_vec_m_in_symbol(int dir, long long first_cycle, long long last_cycle, int line, int tuser,
                        int tones, const int *re, const int *im);

/* The first cycle of every run of cycles in which the input holds TVALID
   with TREADY low. line, tuser and first_cycle are those of the symbol that
   is arriving, and tones_taken the tones of it taken so far (0 at its first
   tone). out_sent is the number of tones of the output symbol in progress of
   the same direction sent before cycle, and out_last_shown the cycle its
   last tone was first shown (0 if not yet). Returns 1 when the model closed
   the head's set, 2 when it cannot tell whether the input was full, 0
   otherwise. */
int gmb_vec_m_in_stall(int dir, long long cycle, int line, int tuser, long long first_cycle,
                       int tones_taken, int out_sent, long long out_last_shown);

/* The first cycle after such a run, in which the input takes a tone or
   drops TVALID. */
void gmb_vec_m_in_stall_end(int dir, long long cycle);

/* The first tone of an output symbol, in the first cycle it is shown on
   TVALID, taken or not. Returns the next expected symbol's line, TUSER and
   tone count, with TLAST due on its last tone. GMB_VEC_OUT_NONE means no
   symbol was due, GMB_VEC_OUT_EARLY that its set was still open 14 cycles
   before by the model's timing (the model then closes it to stay in step). */
int gmb_vec_m_out_begin(int dir, long long cycle, int *line, int *tuser, int *tones);

/* The last tone of that output symbol, with every TDATA seen. first_cycle
   and last_cycle are the transfers of its first and last tones, last_shown
   the cycle its last tone was first shown, and sent[k] the transfer cycle
   of tone k less first_cycle. Returns the number of tones that match none
   of the values the specification allows (0 is a pass), or -1 when no
   symbol had begun. re_expected and im_expected get the matching value, or
   the newest allowed one where none matched. */
int gmb_vec_m_out_end(int dir, long long first_cycle, long long last_cycle, long long last_shown,
                      const int *sent, const int *re_seen, const int *im_seen, int *re_expected,
                      int *im_expected);

/* One sample taken on s_err. data and tuser are the whole TDATA and TUSER.
   Returns GMB_VEC_ERR_*. */
int gmb_vec_m_err_sample(long long cycle, int line, int tuser, int data, int last);

/* An event the model cannot time itself, in the first cycle the testbench
   sees it:
   - GMB_VEC_EV_UPDATE_DONE: US_SYNC_DONE counted (dir ignored);
   - GMB_VEC_EV_CLEAR_DONE, GMB_VEC_EV_FLUSH_DONE: that CTRL command ended;
   - GMB_VEC_EV_SETTLED: every coefficient change from samples and APB
     writes made before cycle has landed (for example after s_err has been
     idle for long enough).
   Returns 0, or 1 when the model had no such operation running. */
int gmb_vec_m_event(int kind, int dir, long long cycle);

/* Expected irq in a cycle: 0, 1, or 2 when either is allowed */
int gmb_vec_m_irq(long long cycle);

/* Model state, the newest values */
int gmb_vec_m_coef(int dir, int tone, int row_line, int column_line);
int gmb_vec_m_diag(int line, int tone, int *d_re, int *d_im, int *r_re, int *r_im, int *r_exp);
void gmb_vec_m_sync_ref(int dir, int *index, int *phase, int *count);
int gmb_vec_m_counter(int addr);
int gmb_vec_m_pending(int dir);
int gmb_vec_m_sync_sets(int dir, int *last_count, int *last_complete);
int gmb_vec_m_updates(void);
int gmb_vec_m_checks(void);

/* Numerics shared with the selftest */
int gmb_vec_recip(int d_re, int d_im, int *r_re, int *r_im, int *r_exp);
void gmb_vec_recip_double(double d_re, double d_im, double *r_re, double *r_im);

/* Double-precision path. It takes the same errors and configuration as the
   fixed-point stores and keeps coefficients and D unrounded, with R = 1/D
   exactly. */
void gmb_vec_d_coef(int dir, int tone, int row_line, int column_line, double *re, double *im);
void gmb_vec_d_diag(int line, int tone, double *d_re, double *d_im);

/* Binder: four lines, per-tone frequency-domain channel for both directions */
void gmb_vec_ch_config(int log2n, int seed, double noise_db, double fext_db);
void gmb_vec_ch_sync_config(int dir, int pilot_log2, int us_scale_log2, int ds_scale_log2);
int gmb_vec_ch_pattern(int dir, int tone);
int gmb_vec_ch_pilot_word(int dir, int line, int word);
void gmb_vec_ch_gain(int dir, int tone, int row_line, int column_line, double *re, double *im);

/* Upstream received tones of one line for seq, in the FFT engine's 32-bit
   format. count is the sync count when the set is a sync set, else -1. */
void gmb_vec_ch_us_symbol(int line, int seq, int count, int *re, int *im);

/* Downstream mapper points of one line for seq (16-bit parts) */
void gmb_vec_ch_ds_symbol(int line, int seq, int count, int *re, int *im);

/* Downstream: one line's precoded tones as sent on m_ds. Once every line of
   mask is in, the CPEs receive, apply their FEQ and form errors. */
void gmb_vec_ch_ds_output(int line, int seq, const int *re, const int *im);
int gmb_vec_ch_ds_receive(int mask, int seq, int count);
void gmb_vec_ch_ds_point(int line, int tone, double *re, double *im);

/* One report sample of line for tone, packed as s_err's TDATA and TUSER */
void gmb_vec_ch_ds_report(int line, int tone, int count, int *data, int *tuser);

/* Residual crosstalk of line over tones lo to hi, in dB against the direct
   path: with the model's coefficients (kind 0), none (1), the double path
   (2), first-order zero forcing (3), full zero forcing (4) */
double gmb_vec_ch_residual(int dir, int line, int lo, int hi, int mask, int kind);

/* Coefficient of a double-precision solution: first-order (kind 3) or full
   (kind 4) zero forcing over the lines of mask, as in gmb_vec_ch_residual */
void gmb_vec_ch_solution(int dir, int kind, int mask, int tone, int row_line, int column_line,
                         double *re, double *im);

/* Double-precision closed loop on the binder alone: syncs sync sets of
   first-order updates at 2^-step from zero, all four lines. */
void gmb_vec_ch_converge(int dir, int syncs, int step);

#ifdef __cplusplus
}
#endif

#endif
