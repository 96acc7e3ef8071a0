/* Correlator model and the periodic training source */

#ifndef GMB_COR_MODEL_H
#define GMB_COR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GMB_COR_WORDS 350
#define GMB_COR_RYY_BASE 0
#define GMB_COR_RXX_BASE 32
#define GMB_COR_C_BASE 160
#define GMB_COR_LANES 40
#define GMB_COR_HISTORY 127
#define GMB_COR_ACC_WIDTH 48

/* One sample as the correlator sees it, with its tag */
typedef struct {
  int value;
  int pos;
  int log2n;
  int period_start;
  int last_kept;
  int moved; /* slip, stuff, offset or frame change in this period */
} gmb_cor_sample_t;

void gmb_cor_reset(void);
void gmb_cor_soft_reset(int line);
void gmb_cor_quiescent(void);
void gmb_cor_sample(int line, const gmb_cor_sample_t *sample);

/* Job control and status as registers see them. Busy is 1, 0, or -1 while
   the block may still be finishing a job that the model has finished. */
int gmb_cor_cfg0_valid(uint32_t value);
void gmb_cor_start(int line, uint32_t cfg0, uint32_t cfg1);
int gmb_cor_busy(int line);
int gmb_cor_last_pass_ends(int line);
uint32_t gmb_cor_status(int line, uint32_t *known);

/* Memory words: the values a read may return (one, or two while a write may
   still be on its way), and a write through the table window */
int gmb_cor_word(int line, int entry, int64_t *values);
void gmb_cor_write(int line, int entry, int64_t value);

#ifdef __cplusplus
}
#endif

#endif
