/* APB decode, register file and table windows */

#include <string.h>

#include "gmb_model_int.h"

/* What the model expects of one APB response */
typedef struct {
  int error;      /* 0, 1, or -1 when either outcome is legal */
  uint32_t data;  /* read data */
  uint32_t known; /* bits of data the model can predict */
  int drop_range; /* DROP_COUNT: data or data + 1 */
} expect_t;

static uint32_t strobe_mask(int strb) {
  uint32_t mask = 0;
  int byte;
  for (byte = 0; byte < 4; byte++)
    if (strb & (1 << byte)) mask |= 0xFFu << (8 * byte);
  return mask;
}

static uint32_t merge(uint32_t old, uint32_t wdata, int strb) {
  uint32_t mask = strobe_mask(strb);
  return (old & ~mask) | (wdata & mask);
}

static void expect_value(expect_t *expect, uint32_t data) {
  expect->data = data;
  expect->known = 0xFFFFFFFFu;
}

static void timed_read(expect_t *expect) {
  if (!gmb_m.quiescent) {
    expect->known = 0;
    gmb_model_skip(GMB_SKIP_TIMED_READ);
  }
}

/* Interrupt status as a value and a mask of known bits */
static void irq_read(const gmb_irq_bit_t *bits, int count, uint32_t *value, uint32_t *known) {
  int bit;
  *value = 0;
  *known = 0;
  for (bit = 0; bit < count; bit++) {
    if (bits[bit].state == GMB_BIT_UNKNOWN) continue;
    *known |= 1u << bit;
    if (bits[bit].state == GMB_BIT_SET) *value |= 1u << bit;
  }
}

static void irq_write(gmb_irq_bit_t *bits, int count, uint32_t ones) {
  int bit;
  for (bit = 0; bit < count; bit++)
    if (ones & (1u << bit)) gmb_irq_clear(&bits[bit]);
}

static void line_irq_read(int line, uint32_t *value, uint32_t *known) {
  gmb_line_t *state = &gmb_m.line[line];

  irq_read(state->irq, GMB_IRQ_LINE_BITS, value, known);

  /* the open symbol may have been dropped at its first kept sample */
  if (gmb_framer_open_symbol(line) && state->irq[GMB_IRQ_SYM_DROP].state != GMB_BIT_SET)
    *known &= ~GMB_LINE_IRQ_SYM_DROP_MASK;
}

static uint32_t line_status(int line) {
  gmb_line_t *state = &gmb_m.line[line];
  uint32_t frame_in_use = GMB_FIELD_PUT(state->log2n, GMB_FRAME_LOG2N) |
                          GMB_FIELD_PUT(state->ce, GMB_FRAME_CE);

  return GMB_FIELD_PUT(state->active_bank, GMB_STATUS_ACTIVE_BANK) |
         GMB_FIELD_PUT(state->bank_pending, GMB_STATUS_BANK_PENDING) |
         GMB_FIELD_PUT(state->slip_pending, GMB_STATUS_SLIP_PENDING) |
         GMB_FIELD_PUT(state->stuff_pending, GMB_STATUS_STUFF_PENDING) |
         GMB_FIELD_PUT(state->offset_pending, GMB_STATUS_OFFSET_PENDING) |
         GMB_FIELD_PUT(state->frame != frame_in_use, GMB_STATUS_FRAME_PENDING) |
         GMB_FIELD_PUT(state->ref_pending, GMB_STATUS_REF_PENDING) |
         GMB_FIELD_PUT(state->load_armed, GMB_STATUS_LOAD_ARMED) |
         GMB_FIELD_PUT(state->load_bank, GMB_STATUS_ACTIVE_LOAD_BANK) |
         GMB_FIELD_PUT(state->gen, GMB_STATUS_GEN) | GMB_FIELD_PUT(state->epoch, GMB_STATUS_EPOCH);
}

static int line_enabled(int line) { return (gmb_m.line[line].ctrl & GMB_CTRL_ENABLE_MASK) != 0; }

/* Line registers */
static void line_register(int line, uint32_t offset, int write, uint32_t wdata, int strb,
                          int pslverr_seen, expect_t *expect) {
  gmb_line_t *state = &gmb_m.line[line];
  int full = strb == 0xF;
  uint32_t value;
  uint32_t known;

  switch (offset) {
    case GMB_CTRL:
      if (write) {
        uint32_t old = state->ctrl;
        state->ctrl = merge(old, wdata, strb) & GMB_CTRL_ALL_MASK;
        if ((state->ctrl ^ old) & GMB_CTRL_ENABLE_MASK)
          gmb_framer_enable(line, (state->ctrl & GMB_CTRL_ENABLE_MASK) != 0);
        if (state->ctrl & GMB_CTRL_ADAPT_MASK) {
          /* adaptation rewrites the coefficients in a way the model does not follow */
          memset(state->coef_known, 0, sizeof state->coef_known);
          state->adapt_seen = 1;
        }
      } else {
        expect_value(expect, state->ctrl);
      }
      return;

    case GMB_CMD:
      if (!write) {
        expect_value(expect, 0);
        return;
      }
      if (!full) {
        expect->error = 1;
        return;
      }
      if (wdata & GMB_CMD_SOFT_RESET_MASK) {
        gmb_framer_soft_reset(line);
        gmb_feq_soft_reset(line);
        return;
      }
      {
        int slip = (wdata & GMB_CMD_SLIP_MASK) != 0;
        int stuff = (wdata & GMB_CMD_STUFF_MASK) != 0;
        int bank = (wdata & GMB_CMD_BANK_SWITCH_MASK) != 0;
        int ref = (wdata & GMB_CMD_REF_SEND_MASK) != 0;
        int refuse = 0;

        if ((slip || stuff) && (state->slip_pending || state->stuff_pending)) refuse = 1;
        if (slip && stuff) refuse = 1;
        if (bank && state->bank_pending) refuse = 1;
        if (ref && state->ref_pending && !state->ref_pending_unsure) refuse = 1;
        if (!refuse && ((ref && state->ref_pending_unsure) || (bank && state->bank_settle > 0))) {
          gmb_model_skip(GMB_SKIP_REFUSAL_RACE);
          expect->error = -1;
          refuse = pslverr_seen;
        } else {
          expect->error = refuse;
        }
        if (refuse) return;
        if (slip) state->slip_pending = 1;
        if (stuff) state->stuff_pending = 1;
        if (bank) state->bank_pending = 1;
        if (ref) gmb_framer_ref_send(line);
      }
      return;

    case GMB_FRAME:
      if (!write) {
        expect_value(expect, state->frame);
        return;
      }
      value = merge(state->frame, wdata, strb) & GMB_FRAME_ALL_MASK;
      if (GMB_FIELD_GET(value, GMB_FRAME_LOG2N) < GMB_FRAME_LOG2N_MIN ||
          GMB_FIELD_GET(value, GMB_FRAME_LOG2N) > (uint32_t)gmb_m.log2n_max ||
          GMB_FIELD_GET(value, GMB_FRAME_CE) > GMB_FRAME_CE_MAX) {
        expect->error = 1;
        return;
      }
      state->frame = value;
      return;

    case GMB_OFFSET:
      if (!write) {
        expect_value(expect, 0);
        return;
      }
      if (!full || state->offset_pending) {
        expect->error = 1;
        return;
      }
      state->offset_pending = 1;
      state->offset_value = (int)GMB_FIELD_GET(wdata, GMB_OFFSET_VALUE);
      return;

    case GMB_TEQ:
      if (write)
        state->teq_shift = merge(state->teq_shift, wdata, strb) & GMB_TEQ_SHIFT_MASK;
      else
        expect_value(expect, state->teq_shift);
      return;

    case GMB_SLOPE:
      if (write)
        state->slope = merge(state->slope, wdata, strb);
      else
        expect_value(expect, state->slope);
      return;

    case GMB_VCXO:
      if (write)
        state->vcxo = merge(state->vcxo, wdata, strb) & GMB_VCXO_WORD_MASK;
      else
        expect_value(expect, state->vcxo);
      return;

    case GMB_LOAD_SWAP:
      if (!write) {
        expect_value(expect, state->load_swap);
        return;
      }
      if (!full || state->load_armed) {
        expect->error = 1;
        return;
      }
      state->load_swap = wdata & GMB_LOAD_SWAP_SEQ_MASK;
      state->load_armed = 1;
      state->load_target = (int)state->load_swap;
      return;

    case GMB_STATUS:
      if (write) {
        expect->error = 1;
        return;
      }
      expect_value(expect, line_status(line));
      if (!gmb_m.quiescent) {
        /* generation changes only with the soft-reset write itself */
        expect->known = GMB_STATUS_GEN_MASK;
        gmb_model_skip(GMB_SKIP_TIMED_READ);
      }
      if (state->ref_pending_unsure) expect->known &= ~GMB_STATUS_REF_PENDING_MASK;
      return;

    case GMB_SEQ:
      if (write) {
        expect->error = 1;
        return;
      }
      expect_value(expect, GMB_FIELD_PUT(state->seq, GMB_SEQ_SEQ) |
                               GMB_FIELD_PUT(state->ref_count, GMB_SEQ_REF_COUNT));
      if (state->ref_count_unsure) expect->known &= ~GMB_SEQ_REF_COUNT_MASK;
      timed_read(expect);
      return;

    case GMB_LINE_IRQ_STATUS:
      if (write) {
        irq_write(state->irq, GMB_IRQ_LINE_BITS, wdata & strobe_mask(strb));
        return;
      }
      line_irq_read(line, &value, &known);
      expect->data = value;
      expect->known = known | ~GMB_LINE_IRQ_ALL_MASK;
      timed_read(expect);
      return;

    case GMB_LINE_IRQ_ENABLE:
      if (write)
        state->irq_enable = merge(state->irq_enable, wdata, strb) & GMB_LINE_IRQ_ALL_MASK;
      else
        expect_value(expect, state->irq_enable);
      return;

    case GMB_DROP_COUNT:
    case GMB_SENT_COUNT:
    case GMB_STUFF_REFUSED_COUNT:
      if (write) {
        expect->error = 1;
        return;
      }
      if (offset == GMB_DROP_COUNT) {
        expect_value(expect, state->drop_count);
        if (gmb_framer_open_symbol(line)) {
          expect->drop_range = 1;
          gmb_model_skip(GMB_SKIP_DROP_OPEN);
        }
      } else if (offset == GMB_SENT_COUNT) {
        expect_value(expect, state->sent_count);
      } else {
        expect_value(expect, state->stuff_refused_count);
      }
      timed_read(expect);
      return;

    default:
      expect->error = 1;
      return;
  }
}

/* Line tables */
static void line_table(int line, uint32_t offset, int write, uint32_t wdata, int strb,
                       int pslverr_seen, expect_t *expect) {
  gmb_line_t *state = &gmb_m.line[line];
  int n_max = gmb_n_max();
  int enabled = line_enabled(line);
  uint32_t word;

  if (write && strb != 0xF) {
    expect->error = 1;
    return;
  }

  /* TEQ banks and gains */
  if (offset >= GMB_TEQ_BANK0 && offset < GMB_FEQ_GAIN) {
    int bank = offset >= GMB_TEQ_BANK1;
    int tap = (int)((offset - GMB_TEQ_BANK(bank)) / 4);
    if (!write) {
      expect_value(expect, (uint32_t)state->teq_tap[bank][tap]);
      return;
    }
    if ((enabled && bank == state->active_bank) || state->bank_pending) {
      expect->error = 1;
      return;
    }
    if (state->bank_settle > 0) {
      gmb_model_skip(GMB_SKIP_REFUSAL_RACE);
      expect->error = -1;
      if (pslverr_seen) return;
    }
    state->teq_tap[bank][tap] = gmb_sext(wdata, GMB_TEQ_COEF_WIDTH);
    return;
  }
  if (offset >= GMB_FEQ_GAIN && offset < GMB_FEQ_GAIN + 4 * GMB_FEQ_GAIN_WORDS) {
    int bits = (int)((offset - GMB_FEQ_GAIN) / 4);
    if (!write) {
      expect_value(expect, (uint32_t)state->gain[bits]);
      return;
    }
    state->gain[bits] = gmb_sext(wdata, GMB_FEQ_GAIN_WIDTH);
    return;
  }

  /* Bit loading banks */
  if ((offset >= GMB_LOAD_BANK0 && offset < GMB_LOAD_BANK0 + 4u * (uint32_t)(n_max / 16)) ||
      (offset >= GMB_LOAD_BANK1 && offset < GMB_LOAD_BANK1 + 4u * (uint32_t)(n_max / 16))) {
    int bank = offset >= GMB_LOAD_BANK1;
    int index = (int)((offset - GMB_LOAD_BANK(bank)) / 4);
    if (!write) {
      if (state->load_known[bank][index])
        expect_value(expect, state->load[bank][index]);
      else
        gmb_model_skip(GMB_SKIP_UNKNOWN_TABLE);
      return;
    }
    if ((enabled && bank == state->load_bank) || (bank != state->load_bank && state->load_armed)) {
      expect->error = 1;
      return;
    }
    state->load[bank][index] = wdata;
    state->load_known[bank][index] = 1;
    return;
  }

  /* Reference window */
  if (offset >= GMB_REF && offset < GMB_REF + 4u * (uint32_t)(n_max / 2)) {
    int index = (int)((offset - GMB_REF) / 4);
    if (!write) {
      if (state->ref_known[index])
        expect_value(expect, state->ref[index]);
      else
        gmb_model_skip(GMB_SKIP_UNKNOWN_TABLE);
      return;
    }
    if (state->ref_pending && !state->ref_pending_unsure) {
      expect->error = 1;
      return;
    }
    if (state->ref_pending_unsure) {
      gmb_model_skip(GMB_SKIP_REFUSAL_RACE);
      expect->error = -1;
      if (pslverr_seen) return;
    }
    state->ref[index] = wdata;
    state->ref_known[index] = 1;
    return;
  }

  /* FEQ coefficients, two words per tone */
  if (offset >= GMB_FCOEF && offset < GMB_FCOEF + 4u * (uint32_t)n_max) {
    int tone = (int)((offset - GMB_FCOEF) / 8);
    int second = ((offset - GMB_FCOEF) / 4) & 1;

    if (!write) {
      if (second) {
        if (gmb_m.snapshot_known)
          expect_value(expect, gmb_m.snapshot);
        else
          gmb_model_skip(state->adapt_seen ? GMB_SKIP_ADAPT_COEF : GMB_SKIP_UNKNOWN_TABLE);
        return;
      }
      gmb_m.snapshot_known = state->coef_known[tone];
      if (!state->coef_known[tone]) {
        gmb_model_skip(state->adapt_seen ? GMB_SKIP_ADAPT_COEF : GMB_SKIP_UNKNOWN_TABLE);
        return;
      }
      gmb_m.snapshot = GMB_FIELD_PUT(state->coef_im[tone], GMB_FCOEF_CI) |
                       ((uint32_t)gmb_sext((uint32_t)state->coef_im[tone], 18) & 0x00FC0000u) |
                       GMB_FIELD_PUT(state->coef_exp[tone], GMB_FCOEF_EXP);
      expect_value(expect, (uint32_t)state->coef_re[tone]);
      return;
    }

    if (state->ctrl & GMB_CTRL_ADAPT_MASK) {
      expect->error = 1;
      return;
    }
    if (!second) {
      gmb_m.staging_re = gmb_sext(wdata, GMB_FCOEF_MANTISSA_WIDTH);
      return;
    }
    word = wdata & 0x00FFFFFFu;
    state->coef_re[tone] = gmb_m.staging_re;
    state->coef_im[tone] = gmb_sext(word, GMB_FCOEF_MANTISSA_WIDTH);
    state->coef_exp[tone] = (int)GMB_FIELD_GET(wdata, GMB_FCOEF_EXP);
    state->coef_known[tone] = 1;
    return;
  }

  expect->error = 1;
}

/* Global registers */
static void global_register(uint32_t offset, int write, uint32_t wdata, int strb,
                            expect_t *expect) {
  uint32_t value;
  uint32_t known;
  int line;

  switch (offset) {
    case GMB_ID:
    case GMB_BUILD:
    case GMB_IRQ_LINES:
    case GMB_DESC_SKIPPED_COUNT:
    case GMB_SYM_UNMATCHED_COUNT:
    case GMB_SYM_SHORT_COUNT:
    case GMB_SYM_LONG_COUNT:
    case GMB_REC_MISSING_COUNT:
    case GMB_AFE_OVERRUN_COUNT:
      if (write) {
        expect->error = 1;
        return;
      }
      break;
    case GMB_SCRATCH:
      if (write)
        gmb_m.scratch = merge(gmb_m.scratch, wdata, strb);
      else
        expect_value(expect, gmb_m.scratch);
      return;
    case GMB_GLOBAL_IRQ_STATUS:
      if (write) {
        irq_write(gmb_m.girq, GMB_GIRQ_BITS, wdata & strobe_mask(strb));
        return;
      }
      irq_read(gmb_m.girq, GMB_GIRQ_BITS, &value, &known);
      expect->data = value;
      expect->known = (known | ~GMB_GLOBAL_IRQ_ALL_MASK) & ~GMB_GLOBAL_IRQ_AFE_OVERRUN_MASK;
      gmb_model_skip(GMB_SKIP_AFE_OVERRUN);
      timed_read(expect);
      return;
    case GMB_GLOBAL_IRQ_ENABLE:
      if (write)
        gmb_m.girq_enable = merge(gmb_m.girq_enable, wdata, strb) & GMB_GLOBAL_IRQ_ALL_MASK;
      else
        expect_value(expect, gmb_m.girq_enable);
      return;
    default:
      expect->error = 1;
      return;
  }

  /* read-only registers */
  switch (offset) {
    case GMB_ID:
      expect_value(expect, GMB_ID_VALUE);
      return;
    case GMB_BUILD:
      expect_value(expect, GMB_FIELD_PUT(gmb_m.num_lines, GMB_BUILD_LINES) |
                               GMB_FIELD_PUT(gmb_m.log2n_max, GMB_BUILD_LOG2N_MAX) |
                               GMB_FIELD_PUT(gmb_m.samples_per_beat, GMB_BUILD_SAMPLES_PER_BEAT));
      return;
    case GMB_IRQ_LINES:
      expect_value(expect, 0);
      for (line = 0; line < gmb_m.num_lines; line++) {
        uint32_t enable = gmb_m.line[line].irq_enable;
        line_irq_read(line, &value, &known);
        if ((value & enable) != 0)
          expect->data |= 1u << line;
        else if ((known & enable) != enable)
          expect->known &= ~(1u << line);
      }
      /* a global bit does not show in IRQ_LINES */
      timed_read(expect);
      return;
    case GMB_DESC_SKIPPED_COUNT:
      expect_value(expect, gmb_m.desc_skipped_count);
      break;
    case GMB_SYM_UNMATCHED_COUNT:
      expect_value(expect, gmb_m.sym_unmatched_count);
      break;
    case GMB_SYM_SHORT_COUNT:
      expect_value(expect, gmb_m.sym_short_count);
      break;
    case GMB_SYM_LONG_COUNT:
      expect_value(expect, gmb_m.sym_long_count);
      break;
    case GMB_REC_MISSING_COUNT:
      expect_value(expect, gmb_m.rec_missing_count);
      break;
    default:
      gmb_model_skip(GMB_SKIP_AFE_OVERRUN);
      return;
  }
  timed_read(expect);
}

int gmb_m_apb(int write, int addr, int wdata, int strb, int prdata_seen, int pslverr_seen) {
  uint32_t address = (uint32_t)addr & 0x1FFFFFu;
  expect_t expect = {0, 0, 0, 0};
  uint32_t seen = (uint32_t)prdata_seen;
  int mismatch = 0;

  strb &= 0xF;
  write = write != 0;
  pslverr_seen = pslverr_seen != 0;

  if (address & 3u) {
    expect.error = 1;
  } else if (address >= GMB_GLOBAL_BASE) {
    global_register(address - GMB_GLOBAL_BASE, write, (uint32_t)wdata, strb, &expect);
  } else {
    int line = (int)(address / GMB_LINE_STRIDE);
    uint32_t offset = address % GMB_LINE_STRIDE;
    if (!gmb_line_valid(line))
      expect.error = 1;
    else if (offset < 0x100)
      line_register(line, offset, write, (uint32_t)wdata, strb, pslverr_seen, &expect);
    else
      line_table(line, offset, write, (uint32_t)wdata, strb, pslverr_seen, &expect);
  }

  gmb_m.checks++;
  if (expect.error >= 0 && expect.error != pslverr_seen) {
    gmb_model_error("APB %s 0x%06x: pslverr %d, expected %d", write ? "write" : "read", address,
                    pslverr_seen, expect.error);
    return 1;
  }
  if (write || pslverr_seen) return 0;

  if (expect.drop_range)
    mismatch = seen != expect.data && seen != expect.data + 1;
  else
    mismatch = ((seen ^ expect.data) & expect.known) != 0;
  if (mismatch) {
    gmb_model_error("APB read 0x%06x: prdata 0x%08x, expected 0x%08x%s (known bits 0x%08x)",
                    address, seen, expect.data, expect.drop_range ? " or one more" : "",
                    expect.known);
    return 1;
  }
  return 0;
}
