/* Training sequencer hooks into the register file and the FEQ model */

#ifndef GMB_TRAIN_H
#define GMB_TRAIN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

void gmb_train_ctrl(int line, uint32_t old_ctrl, uint32_t new_ctrl);
void gmb_train_pilot_write(int line);

/* FEQ events that end the sequencer's AVERAGE, REFERENCE and DATA steps */
void gmb_train_feq_averaged(int line);
void gmb_train_feq_trained(int line);
void gmb_train_feq_swapped(int line);

/* Sequencer interrupt bits for IRQ_LINES, and the FEQ duties a running sequence owns */
void gmb_train_irq_lines(int line, uint32_t *set, uint32_t *unknown);
int gmb_tseq_holds_feq(int line);

/* The testbench's word that a line was held across the DATA step's FRAME write */
void gmb_train_line_held(int line);

/* FEQ training or error power start, as CMD starts them */
void gmb_regs_feq_start(int line, int train, int epower);

#ifdef __cplusplus
}
#endif

#endif
