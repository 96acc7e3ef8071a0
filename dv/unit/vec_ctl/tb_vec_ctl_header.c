/* Register header values, looked up by name from the testbench */

#include <string.h>

#include "../../../sw/gmb_vec_regs.h"

struct header_entry {
  const char *name;
  unsigned value;
};

#define ENTRY(macro) {#macro, (unsigned)(macro)}

static const struct header_entry header_entries[] = {
    ENTRY(GMB_VEC_GLOBAL_REG(GMB_VEC_ID)),
    ENTRY(GMB_VEC_GLOBAL_REG(GMB_VEC_IRQ_STATUS)),
    ENTRY(GMB_VEC_GLOBAL_REG(GMB_VEC_IRQ_ENABLE)),
    ENTRY(GMB_VEC_GLOBAL_REG(GMB_VEC_IRQ_STATUS2)),
    ENTRY(GMB_VEC_GLOBAL_REG(GMB_VEC_IRQ_ENABLE2)),
    ENTRY(GMB_VEC_GLOBAL_REG(GMB_VEC_ERR_APPLIED)),
    ENTRY(GMB_VEC_GLOBAL_REG(GMB_VEC_US_SYNC_DONE)),
    ENTRY(GMB_VEC_ID_VALUE),
    ENTRY(GMB_VEC_US_REG(GMB_VEC_CTRL)),
    ENTRY(GMB_VEC_US_REG(GMB_VEC_LOG2N)),
    ENTRY(GMB_VEC_US_REG(GMB_VEC_SYNC_COUNT)),
    ENTRY(GMB_VEC_DS_REG(GMB_VEC_SYNC_SCALE)),
    ENTRY(GMB_VEC_DS_REG(GMB_VEC_ERR_AGE)),
    ENTRY(GMB_VEC_US_REG(GMB_VEC_SET_OFFSET(3))),
    ENTRY(GMB_VEC_DS_REG(GMB_VEC_STEP(2))),
    ENTRY(GMB_VEC_US_REG(GMB_VEC_MISSING(1))),
    ENTRY(GMB_VEC_DS_REG(GMB_VEC_LATE(3))),
    ENTRY(GMB_VEC_US_REG(GMB_VEC_SIZE(0))),
    ENTRY(GMB_VEC_DS_REG(GMB_VEC_SAT(2))),
    ENTRY(GMB_VEC_DS_REG(GMB_VEC_ERR_DROP(1))),
    ENTRY(GMB_VEC_US_REG(GMB_VEC_FLUSH_DROP)),
    ENTRY(GMB_VEC_DS_REG(GMB_VEC_COEF_DATA)),
    ENTRY(GMB_VEC_US_REG(GMB_VEC_PATTERN_DATA)),
    ENTRY(GMB_VEC_US_REG(GMB_VEC_DIAG_R_EXP)),
    ENTRY(GMB_VEC_DS_REG(GMB_VEC_PILOT(3, 7))),
    ENTRY(GMB_VEC_CTRL_CLEAR_LINE_MASK),
    ENTRY(GMB_VEC_STATUS_UPDATE_BUSY_MASK),
    ENTRY(GMB_VEC_BAND_HI_MASK),
    ENTRY(GMB_VEC_BAND_RESET),
    ENTRY(GMB_VEC_LOG2N_RESET),
    ENTRY(GMB_VEC_SYNC_PERIOD_RESET),
    ENTRY(GMB_VEC_ERR_AGE_RESET),
    ENTRY(GMB_VEC_STEP_RESET),
    ENTRY(GMB_VEC_STEP_DSTEP_MASK),
    ENTRY(GMB_VEC_COEF_ADDR_COLUMN_MASK),
    ENTRY(GMB_VEC_COEF_DIAGONAL),
    ENTRY(GMB_VEC_DIAG_ADDR_LINE_MASK),
    ENTRY(GMB_VEC_DIAG_R_EXP_VALID_MASK),
    ENTRY(GMB_VEC_IRQ_DS_SAT_MASK),
    ENTRY(GMB_VEC_IRQ2_US_SYNC_DONE_MASK),
    ENTRY(GMB_VEC_IRQ2_DS_VEC_REFUSED_MASK),
    ENTRY(GMB_VEC_PATTERN_IM_SIGN(3)),
};

/* Returns 1 and the value when the name is known, 0 otherwise */
int tb_vec_ctl_header(const char *name, unsigned *value) {
  for (size_t index = 0; index < sizeof header_entries / sizeof header_entries[0]; index++) {
    if (strcmp(name, header_entries[index].name) == 0) {
      *value = header_entries[index].value;
      return 1;
    }
  }
  return 0;
}
