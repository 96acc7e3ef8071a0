/* Control's lock flag per line, kept for the training sequencer */

#ifndef GMB_TRAIN_H
#define GMB_TRAIN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

void gmb_train_ctrl(int line, uint32_t old_ctrl, uint32_t new_ctrl);
void gmb_train_pilot_write(int line);

#ifdef __cplusplus
}
#endif

#endif
