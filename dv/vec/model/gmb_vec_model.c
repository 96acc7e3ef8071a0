/* Gambrel-VX transaction-level reference model */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gmb_vec_model_int.h"

#define NEVER ((long long)1 << 62)
#define SLACK 64
#define HISTORY 8
#define REG_HISTORY 256
#define SETS_MAX 32
#define GROUPS 4096
#define COUNTER_RING 512
#define SYNC_TABLE 16
#define AREA_TONES 8192
#define QUEUE_SYMBOLS 16
#define OPEN_SETS 4
#define CLEAR_CYCLES_MIN GMB_VEC_TONES_MAX
#define STORED_MAX 64

/* Matrix timing seen at the ports */
#define TAKE_LEAD 14
#define READ_AHEAD 12
#define FREE_DELAY 3
#define FREE_BEFORE_SHOWN 9
#define FREE_SPREAD 4

/* Cycles a FLUSH write may take to reach the buffer, in which the matrix can still take a
   symbol that is then dropped */
#define FLUSH_REACH 16

enum { KIND_MISSING, KIND_LATE, KIND_SIZE, KIND_SAT, KIND_ERR_DROP, KINDS };
enum {
  GLOBAL_APPLIED,
  GLOBAL_DROP_AGE,
  GLOBAL_DROP_ADAPT,
  GLOBAL_DROP_INCOMPLETE,
  GLOBAL_DROP_BAND,
  GLOBAL_SYNC_SKIP,
  GLOBAL_SYNC_DONE,
  GLOBALS
};

/* Second status word */
#define IRQ2_CLEAR_DONE 4
#define IRQ2_FLUSH_DONE 6
#define IRQ2_SYNC_SKIP 8
#define IRQ2_VEC_REFUSED 9
#define IRQ2_SYNC_DONE 11

typedef struct {
  int vec_mask;
  int adapt_mask;
  int log2n;
  int band_lo;
  int band_hi;
  int decim;
  int step[GMB_VEC_LINES];
  int dstep[GMB_VEC_LINES];
  int set_offset[GMB_VEC_LINES];
  int set_timeout;
  int sync_period;
  int pilot_log2;
  int sync_scale;
  int err_age;
} regs_t;

/* One stored word with the versions a reader may still see */
typedef struct {
  int32_t value[HISTORY][6];
  long long low[HISTORY];
  long long high[HISTORY];
  int group[HISTORY];
  int count;
  int known;
} cell_t;

/* A change of a coefficient row, kept while its landing is open so that an
   APB write meeting it can be checked in either acceptance order */
enum { OP_SET, OP_SUB, OP_ADD32 };

typedef struct {
  int kind;
  int mask;
  int64_t value[6];
  int group;
} row_op_t;

#define PENDING_OPS 4
#define ALTERNATIVES 4

typedef struct {
  int32_t base[6];
  row_op_t ops[PENDING_OPS];
  int count;
  int alternatives;
  int32_t alternative[ALTERNATIVES][6];
} order_t;

typedef struct {
  int total;
  long long stamp[COUNTER_RING];
  long long sure[COUNTER_RING];
  int ring_count;
  int ring_next;
  int maybe;
} counter_t;

typedef struct {
  long long first;
  long long first_sure;
  long long last;
  long long maybe;
  int waiting;
} status_bit_t;

typedef struct symbol {
  int line;
  int tuser;
  int tones;
  int taken;
  int32_t *re;
  int32_t *im;
  long long first;
  long long last;
  int set;
  int member;
  int begun;
  long long out_first;
  struct symbol *next;
} symbol_t;

/* Storage a symbol holds, kept in arrival order until it is surely given back. While the
   window is open the symbol is named, and once its releasing read has been sent the window
   is copied here. */
typedef struct {
  int line;
  int tones;
  symbol_t *symbol;
  long long low;
  long long high;
} stored_t;

/* The other outcome of a flush that dropped the first member of a set the matrix may
   have taken: the reference as that set left it and, for a sync set, its table entry */
typedef struct {
  int valid;
  int ref_index;
  int ref_phase;
  int ref_count;
  int entry_valid;
  int entry_count;
  int entry_complete;
  regs_t entry_cfg;
} taken_t;

typedef struct {
  int used;
  int index;
  long long open_cycle;
  regs_t cfg;
  int present;
  symbol_t *members[GMB_VEC_LINES];
  int state;
  int forgotten;
  int left;
  int ended;
  int sync;
  int count;
  int skipped;
  int dropped;
  int stall_unsure;
  long long due;
  int due_history;
  int32_t *err_re[GMB_VEC_LINES];
  int32_t *err_im[GMB_VEC_LINES];
} set_t;

enum { SET_OPEN, SET_COMPLETE, SET_CLOSED };

typedef struct {
  int valid;
  int count;
  int complete;
  regs_t cfg;
} sync_entry_t;

typedef struct {
  regs_t regs;
  regs_t history[REG_HISTORY];
  long long history_cycle[REG_HISTORY];
  int history_count;

  int stage_index;
  int stage_phase;
  int ref_index;
  int ref_phase;
  int ref_count;
  long long commit_cycle;
  int before_index;
  int before_phase;
  int before_count;
  taken_t taken;
  int coef_addr;
  int pattern_addr;
  int diag_addr;
  int diag_stage_re;
  int snap[6];
  int snap_unknown;
  uint32_t pilot[GMB_VEC_LINES][8];
  uint8_t pattern[GMB_VEC_TONES_MAX];
  uint8_t pattern_known[GMB_VEC_TONES_MAX];

  symbol_t *head;
  symbol_t *tail;
  stored_t stored[STORED_MAX];
  int stored_count;
  long long recent_sent[READ_AHEAD];
  set_t sets[SETS_MAX];
  int last_closed_valid;
  int last_closed;

  int flush_busy;
  int flush_inferred;
  long long flush_cmd;
  long long flush_done;
  int arriving_valid;
  long long arriving_first;
  int arriving_unknown;

  int stall_on;
  long long stall_start;
  long long stall_end;
  int stall_line;
  int stall_tuser;
  long long stall_first;
  int stall_taken;

  int clear_busy;
  int clear_lines;
  long long clear_cmd;
  int clear_group;

  counter_t counters[KINDS][GMB_VEC_LINES];
  counter_t flush_drop;

  sync_entry_t table[SYNC_TABLE];
  int table_next;
  int sync_sets;
  int last_sync_count;
  int last_sync_complete;
} direction_t;

static direction_t dirs[2];
static cell_t coef_cells[2][VEC_ROWS];
static order_t coef_order[2][VEC_ROWS];
static order_t diag_order[VEC_ROWS];
static cell_t diag_cells[VEC_ROWS];
static counter_t globals[GLOBALS];
static status_bit_t status[2][32];
static int irq_enable[2];
static long long group_end[GROUPS];
static int group_id[GROUPS];
static int group_next = 1;
static int settle_group[2];
static int update_busy;
static int update_group;
static long long update_formed;

/* What the running upstream update was formed from, kept until it is done so that a
   D write meeting it can give the canceller rows of the other order */
static struct {
  int valid;
  regs_t cfg;
  int count;
  int32_t err_re[GMB_VEC_LINES][GMB_VEC_TONES_MAX];
  int32_t err_im[GMB_VEC_LINES][GMB_VEC_TONES_MAX];
  int8_t x_re[GMB_VEC_LINES][GMB_VEC_TONES_MAX];
  int8_t x_im[GMB_VEC_LINES][GMB_VEC_TONES_MAX];
} update_context;
static int update_pending_set;
static int updates_done;
static int model_checks;
static long long now;

/* GMB_VEC_MODEL_TRACE=1 in the environment prints every decision */
static int tracing(void) {
  static int state = -1;
  if (state < 0) state = getenv("GMB_VEC_MODEL_TRACE") != NULL;
  return state;
}

/* GMB_VEC_MODEL_TRACE_TONE=k also prints the upstream update and output of tone k */
static int trace_tone(int tone) {
  static int chosen = -2;
  if (chosen == -2) {
    const char *value = getenv("GMB_VEC_MODEL_TRACE_TONE");
    chosen = value ? atoi(value) : -1;
  }
  return chosen >= 0 && tone == chosen;
}

static void trace_row(const char *label, const int32_t *row) {
  printf(" %s (%d,%d) (%d,%d) (%d,%d)", label, row[0], row[1], row[2], row[3], row[4], row[5]);
}

static void complain(const char *format, const char *detail, long long cycle) {
  model_checks++;
  printf("VEC MODEL @%lld: ", cycle);
  printf(format, detail);
  printf("\n");
}

/* Version groups */
static int group_new(void) {
  int id = group_next++;
  group_id[id % GROUPS] = id;
  group_end[id % GROUPS] = NEVER;
  return id;
}

static void group_close(int id, long long cycle) {
  if (id > 0 && group_id[id % GROUPS] == id) group_end[id % GROUPS] = cycle;
}

static long long version_high(const cell_t *cell, int version) {
  int id = cell->group[version];
  if (id <= 0) return cell->high[version];
  if (group_id[id % GROUPS] != id) return cell->low[version];
  return group_end[id % GROUPS];
}

/* Cells */
static const int32_t *cell_newest(const cell_t *cell) { return cell->value[cell->count - 1]; }

static void cell_push(cell_t *cell, const int32_t *value, int width, long long low, long long high,
                      int group) {
  int slot;
  if (cell->count == 0) {
    memset(cell->value[0], 0, sizeof cell->value[0]);
    cell->low[0] = -NEVER;
    cell->high[0] = -NEVER;
    cell->group[0] = 0;
    cell->count = 1;
  }
  if (cell->count == HISTORY) {
    memmove(&cell->value[0], &cell->value[1], sizeof cell->value[0] * (HISTORY - 1));
    memmove(&cell->low[0], &cell->low[1], sizeof cell->low[0] * (HISTORY - 1));
    memmove(&cell->high[0], &cell->high[1], sizeof cell->high[0] * (HISTORY - 1));
    memmove(&cell->group[0], &cell->group[1], sizeof cell->group[0] * (HISTORY - 1));
    cell->count--;
  }
  slot = cell->count++;
  memset(cell->value[slot], 0, sizeof cell->value[slot]);
  memcpy(cell->value[slot], value, sizeof(int32_t) * width);
  cell->low[slot] = low;
  cell->high[slot] = high;
  cell->group[slot] = group;
}

/* Versions a reader in cycles first to last may have seen, oldest first */
static int cell_candidates(const cell_t *cell, long long first, long long last, int *list) {
  int base = 0;
  int version;
  int count = 0;
  for (version = 1; version < cell->count; version++)
    if (version_high(cell, version) < first) base = version;
  for (version = base; version < cell->count; version++)
    if (version == base || cell->low[version] <= last) list[count++] = version;
  return count;
}

static void cell_settle(cell_t *cell, long long cycle) {
  int version;
  int base = 0;
  for (version = 1; version < cell->count; version++)
    if (version_high(cell, version) < cycle - 100000) base = version;
  if (base == 0) return;
  memmove(&cell->value[0], &cell->value[base], sizeof cell->value[0] * (cell->count - base));
  memmove(&cell->low[0], &cell->low[base], sizeof cell->low[0] * (cell->count - base));
  memmove(&cell->high[0], &cell->high[base], sizeof cell->high[0] * (cell->count - base));
  memmove(&cell->group[0], &cell->group[base], sizeof cell->group[0] * (cell->count - base));
  cell->count -= base;
}

/* Counters with the cycles of their recent events. An event is possible from its stamp and
   sure from its sure cycle, which report samples only get when the reports have settled,
   because the report queue judges them at times the testbench cannot see. */
static void counter_event_at(counter_t *counter, long long cycle, long long sure) {
  if (counter->total < 0xFFFF) counter->total++;
  counter->stamp[counter->ring_next] = cycle;
  counter->sure[counter->ring_next] = sure;
  counter->ring_next = (counter->ring_next + 1) % COUNTER_RING;
  if (counter->ring_count < COUNTER_RING) counter->ring_count++;
}

static void counter_event(counter_t *counter, long long cycle) {
  counter_event_at(counter, cycle, cycle + SLACK);
}

static void counter_range(const counter_t *counter, long long cycle, int *low, int *high) {
  int index;
  int later = 0;
  int unsure = 0;
  for (index = 0; index < counter->ring_count; index++) {
    if (counter->stamp[index] > cycle) later++;
    if (counter->sure[index] > cycle) unsure++;
  }
  *high = counter->total - later + counter->maybe;
  *low = counter->total - unsure;
  if (*high > 0xFFFF) *high = 0xFFFF;
  if (*high < 0) *high = 0;
  if (*low < 0) *low = 0;
}

static void counter_settle(counter_t *counter, long long cycle) {
  int index;
  for (index = 0; index < counter->ring_count; index++)
    if (counter->sure[index] == NEVER) counter->sure[index] = cycle;
}

/* An event not yet sure at the clear may still count after it */
static void counter_clear(counter_t *counter, long long cycle) {
  long long kept[COUNTER_RING];
  long long kept_sure[COUNTER_RING];
  int count = 0;
  int unsure = 0;
  int index;
  for (index = 0; index < counter->ring_count; index++) {
    if (counter->stamp[index] > cycle) {
      kept[count] = counter->stamp[index];
      kept_sure[count++] = counter->sure[index];
    } else if (counter->sure[index] > cycle) {
      unsure++;
    }
  }
  memset(counter, 0, sizeof *counter);
  for (index = 0; index < count; index++) counter_event_at(counter, kept[index], kept_sure[index]);
  counter->maybe = unsure;
}

/* Interrupt status */
static void status_event_at(int word, int bit, long long cycle, long long sure) {
  status_bit_t *entry = &status[word][bit];
  if (cycle < entry->first) entry->first = cycle;
  if (sure < entry->first_sure) entry->first_sure = sure;
  if (sure == NEVER) entry->waiting = 1;
  if (cycle > entry->last || entry->last == NEVER) entry->last = cycle;
}

static void status_event(int word, int bit, long long cycle) {
  status_event_at(word, bit, cycle, cycle + SLACK);
}

static void status_settle(long long cycle) {
  int word;
  int bit;
  for (word = 0; word < 2; word++)
    for (bit = 0; bit < 32; bit++) {
      status_bit_t *entry = &status[word][bit];
      if (!entry->waiting) continue;
      entry->waiting = 0;
      if (cycle < entry->first_sure) entry->first_sure = cycle;
    }
}

static void status_clear(int word, uint32_t mask, long long cycle) {
  int bit;
  for (bit = 0; bit < 32; bit++) {
    status_bit_t *entry = &status[word][bit];
    if (!((mask >> bit) & 1)) continue;
    if (entry->waiting) {
      /* an event still to be judged can set the bit again after the write */
      entry->maybe = entry->first < entry->maybe ? entry->first : entry->maybe;
      entry->first = NEVER;
      entry->first_sure = NEVER;
      entry->last = NEVER;
      continue;
    }
    if (entry->last != NEVER && entry->last >= cycle) {
      entry->first = entry->last;
      entry->first_sure = entry->last + SLACK;
    } else {
      entry->first = NEVER;
      entry->first_sure = NEVER;
      entry->last = NEVER;
    }
    if (entry->maybe < cycle) entry->maybe = NEVER;
  }
}

static int sending_line(int dir, long long cycle);

/* Bits that are surely set, and bits that may be set */
static void status_range(int word, long long cycle, uint32_t *sure, uint32_t *maybe) {
  int bit;
  int dir;
  *sure = 0;
  *maybe = 0;

  /* The SAT events of a member being sent are known only at its last tone */
  for (dir = 0; dir < 2 && word == 0; dir++) {
    int line = sending_line(dir, cycle);
    if (line >= 0) *maybe |= 1u << (dir * 16 + KIND_SAT * 4 + line);
  }
  for (bit = 0; bit < 32; bit++) {
    long long first = status[word][bit].first;
    if (status[word][bit].first_sure <= cycle) *sure |= 1u << bit;
    if (first <= cycle || status[word][bit].maybe <= cycle) *maybe |= 1u << bit;
  }
}

static void line_event(int dir, int kind, int line, long long cycle) {
  counter_event(&dirs[dir].counters[kind][line], cycle);
  if (kind == KIND_ERR_DROP)
    status_event(1, line, cycle);
  else
    status_event(0, dir * 16 + kind * 4 + line, cycle);
}

/* An event that may or may not have happened, from a row the model does not know */
static void line_event_maybe(int dir, int kind, int line, long long cycle) {
  counter_t *counter = &dirs[dir].counters[kind][line];
  status_bit_t *entry = &status[0][dir * 16 + kind * 4 + line];
  if (counter->maybe < 0xFFFF) counter->maybe++;
  if (cycle < entry->maybe) entry->maybe = cycle;
}

static void global_event(int which, long long cycle) { counter_event(&globals[which], cycle); }

/* Registers */
static void regs_reset(regs_t *regs) {
  int line;
  memset(regs, 0, sizeof *regs);
  regs->log2n = 13;
  regs->band_lo = 0;
  regs->band_hi = 0xFFF;
  regs->sync_period = 257;
  regs->err_age = 4;
  for (line = 0; line < GMB_VEC_LINES; line++) {
    regs->step[line] = 4;
    regs->dstep[line] = 4;
  }
}

static void regs_commit(int dir, long long cycle) {
  direction_t *d = &dirs[dir];
  int slot = d->history_count % REG_HISTORY;
  d->history[slot] = d->regs;
  d->history_cycle[slot] = cycle;
  d->history_count++;
}

/* Configuration as it stood for an event in cycle: writes of earlier cycles only */
static const regs_t *regs_at(int dir, long long cycle) {
  direction_t *d = &dirs[dir];
  int back;
  int limit = d->history_count < REG_HISTORY ? d->history_count : REG_HISTORY;
  for (back = 1; back <= limit; back++) {
    int slot = (d->history_count - back) % REG_HISTORY;
    if (d->history_cycle[slot] < cycle) return &d->history[slot];
  }
  return &d->history[(d->history_count - limit) % REG_HISTORY];
}

/* First cycle after start at which a set opened at open times out, by the live register */
static long long timeout_cycle(int dir, long long open, long long after) {
  direction_t *d = &dirs[dir];
  int limit = d->history_count < REG_HISTORY ? d->history_count : REG_HISTORY;
  int back;
  for (back = limit; back >= 1; back--) {
    int slot = (d->history_count - back) % REG_HISTORY;
    long long begin = d->history_cycle[slot] + 1;
    long long end = back > 1 ? d->history_cycle[(d->history_count - back + 1) % REG_HISTORY] + 1
                             : NEVER;
    int timeout = d->history[slot].set_timeout;
    long long candidate;
    if (timeout == 0) continue;
    candidate = open + timeout;
    if (candidate < begin) candidate = begin;
    if (candidate <= after) candidate = after + 1;
    if (candidate < end) return candidate;
  }
  return NEVER;
}

/* Sync points */
static void sync_point(int dir, int line, int tone, int count, int *x_re, int *x_im) {
  direction_t *d = &dirs[dir];
  int length_mask = (1 << d->regs.pilot_log2) - 1;
  int entry = count & length_mask;
  int pilot = (d->pilot[line][entry >> 5] >> (entry & 31)) & 1;
  int byte = d->pattern[tone & 0xFFF];
  int sign = pilot ? -1 : 1;
  *x_re = ((byte >> (2 * line)) & 1) ? -sign : sign;
  *x_im = ((byte >> (2 * line + 1)) & 1) ? -sign : sign;
}

/* Coefficient terms */
static int term_re(const int32_t *row, int term) { return row[2 * term]; }
static int term_im(const int32_t *row, int term) { return row[2 * term + 1]; }

static void op_apply(const row_op_t *op, int32_t *row) {
  int part;
  for (part = 0; part < 6; part++) {
    if (!((op->mask >> (part / 2)) & 1)) continue;
    if (op->kind == OP_SET)
      row[part] = (int32_t)op->value[part];
    else if (op->kind == OP_SUB)
      row[part] = (int32_t)vec_sat(row[part] - op->value[part], 16);
    else
      row[part] = (int32_t)vec_sat(row[part] + op->value[part], 32);
  }
}

static int group_open_at(int id, long long cycle) {
  if (id <= 0 || group_id[id % GROUPS] != id) return 0;
  return group_end[id % GROUPS] >= cycle;
}

static void order_add(order_t *order, const int32_t *value, const int32_t *main) {
  int index;
  if (memcmp(value, main, sizeof(int32_t) * 6) == 0) return;
  for (index = 0; index < order->alternatives; index++)
    if (memcmp(value, order->alternative[index], sizeof(int32_t) * 6) == 0) return;
  if (order->alternatives < ALTERNATIVES)
    memcpy(order->alternative[order->alternatives++], value, sizeof(int32_t) * 6);
}

static void store_op(cell_t *cell, order_t *order, row_op_t *op, long long low, long long high,
                     int group) {
  int32_t row[6];
  int index;
  int position;

  if (cell->count)
    memcpy(row, cell_newest(cell), sizeof row);
  else
    memset(row, 0, sizeof row);

  /* Changes that have surely landed join the base */
  while (order->count > 0 && !group_open_at(order->ops[0].group, low)) {
    op_apply(&order->ops[0], order->base);
    memmove(&order->ops[0], &order->ops[1], sizeof order->ops[0] * (PENDING_OPS - 1));
    order->count--;
  }
  if (order->count == 0) memcpy(order->base, row, sizeof row);

  for (index = 0; index < order->alternatives; index++) op_apply(op, order->alternative[index]);
  op_apply(op, row);

  /* Other acceptance orders: this change ahead of some of those still landing, though
     never ahead of a change of its own group */
  for (position = order->count - 1; position >= 0; position--) {
    int32_t other[6];
    if (group > 0 && order->ops[position].group == group) break;
    memcpy(other, order->base, sizeof other);
    for (index = 0; index < position; index++) op_apply(&order->ops[index], other);
    op_apply(op, other);
    for (index = position; index < order->count; index++) op_apply(&order->ops[index], other);
    order_add(order, other, row);
  }

  cell_settle(cell, low);
  cell_push(cell, row, 6, low, high, group);

  if (group > 0 && group_open_at(group, low)) {
    if (order->count == PENDING_OPS) {
      op_apply(&order->ops[0], order->base);
      memmove(&order->ops[0], &order->ops[1], sizeof order->ops[0] * (PENDING_OPS - 1));
      order->count--;
    }
    order->ops[order->count] = *op;
    order->ops[order->count].group = group;
    order->count++;
  } else if (order->count > 0) {
    op_apply(op, order->base);
  }
}

static void coef_op(int dir, int row_line, int tone, row_op_t *op, long long low, long long high,
                    int group) {
  int row_index = tone * GMB_VEC_LINES + row_line;
  store_op(&coef_cells[dir][row_index], &coef_order[dir][row_index], op, low, high, group);
  if (tracing() && dir == GMB_VEC_DIR_US && op->kind == OP_SET && op->mask != 7)
    printf("VEC TRACE @%lld: us COEF write tone %d row %d mask %d, %d landing, %d other orders\n",
           low, tone, row_line, op->mask, coef_order[dir][row_index].count,
           coef_order[dir][row_index].alternatives);
}

/* A seen row that matches only another order is adopted */
static int store_adopt(cell_t *cell, order_t *order, int alternative, long long cycle) {
  cell_push(cell, order->alternative[alternative], 6, cycle, cycle, 0);
  memcpy(order->base, order->alternative[alternative], sizeof order->base);
  order->alternatives = 0;
  order->count = 0;
  return 1;
}

static int coef_adopt(int dir, int row_index, int alternative, long long cycle) {
  return store_adopt(&coef_cells[dir][row_index], &coef_order[dir][row_index], alternative, cycle);
}

/* A window read sees one term only: the other orders that agree on it stay possible, and
   those that differ are dropped. With main set, the newest value itself was seen. */
static void coef_seen_term(int dir, int row_index, int term, int alternative, int main,
                           long long cycle) {
  cell_t *cell = &coef_cells[dir][row_index];
  order_t *order = &coef_order[dir][row_index];
  int32_t seen[6];
  int kept = 0;
  int other;

  memcpy(seen, main ? cell_newest(cell) : order->alternative[alternative], sizeof seen);
  for (other = 0; other < order->alternatives; other++) {
    if (!main && other == alternative) continue;
    if (term_re(order->alternative[other], term) != term_re(seen, term) ||
        term_im(order->alternative[other], term) != term_im(seen, term))
      continue;
    if (kept != other) memcpy(order->alternative[kept], order->alternative[other], sizeof seen);
    kept++;
  }
  if (!main) {
    cell_push(cell, seen, 6, cycle, cycle, 0);
    memcpy(order->base, seen, sizeof order->base);
    order->count = 0;
  }
  order->alternatives = kept;
}

static void diag_change(int line, int tone, int kind, int64_t re, int64_t im, long long low,
                        long long high, int group) {
  int row_index = tone * GMB_VEC_LINES + line;
  row_op_t op;
  memset(&op, 0, sizeof op);
  op.kind = kind;
  op.mask = 1;
  op.value[0] = re;
  op.value[1] = im;
  store_op(&diag_cells[row_index], &diag_order[row_index], &op, low, high, group);
  if (trace_tone(tone)) {
    const order_t *order = &diag_order[row_index];
    const int32_t *value = cell_newest(&diag_cells[row_index]);
    int other;
    printf("VEC TRACE @%lld: us D%d tone %d change %d (%lld,%lld) group %d gives (%d,%d), %d "
           "landing, %d other orders:", low, line, tone, kind, (long long)re, (long long)im, group,
           value[0], value[1], order->count, order->alternatives);
    for (other = 0; other < order->alternatives; other++)
      printf(" (%d,%d)", order->alternative[other][0], order->alternative[other][1]);
    printf("\n");
  }
}

/* Reciprocal of a direct-path estimate */
int gmb_vec_recip(int d_re, int d_im, int *r_re, int *r_im, int *r_exp) {
  int64_t a = d_re;
  int64_t b = d_im;
  int64_t magnitude = a < 0 ? -a : a;
  int64_t other = b < 0 ? -b : b;
  int64_t an;
  int64_t bn;
  int64_t q;
  int bits = 0;
  int shift;

  if (a == 0 && b == 0) {
    *r_re = 0;
    *r_im = 0;
    *r_exp = 0;
    return 0;
  }
  if (other > magnitude) magnitude = other;
  while ((magnitude >> bits) != 0) bits++;
  shift = bits - 15;
  if (shift >= 0) {
    an = a >> shift;
    bn = b >> shift;
  } else {
    an = a * ((int64_t)1 << -shift);
    bn = b * ((int64_t)1 << -shift);
  }
  q = an * an + bn * bn;
  {
    int64_t u_re = an * ((int64_t)1 << 28);
    int64_t u_im = -bn * ((int64_t)1 << 28);
    int64_t m_re = u_re < 0 ? -u_re : u_re;
    int64_t m_im = u_im < 0 ? -u_im : u_im;
    int64_t q_re = (2 * m_re + q) / (2 * q);
    int64_t q_im = (2 * m_im + q) / (2 * q);
    *r_re = (int)(u_re < 0 ? -q_re : q_re);
    *r_im = (int)(u_im < 0 ? -q_im : q_im);
  }
  *r_exp = 28 + shift;
  return 1;
}

static void set_free(set_t *set);

/* Reset */
void gmb_vec_m_reset(long long cycle) {
  int dir;
  int index;

  for (dir = 0; dir < 2; dir++) {
    direction_t *d = &dirs[dir];
    symbol_t *symbol = d->head;
    while (symbol) {
      symbol_t *next = symbol->next;
      if (!symbol->member) {
        free(symbol->re);
        free(symbol->im);
        free(symbol);
      }
      symbol = next;
    }
    for (index = 0; index < SETS_MAX; index++)
      if (d->sets[index].used) set_free(&d->sets[index]);
    {
      uint8_t pattern[GMB_VEC_TONES_MAX];
      uint8_t known[GMB_VEC_TONES_MAX];
      memcpy(pattern, d->pattern, sizeof pattern);
      memcpy(known, d->pattern_known, sizeof known);
      memset(d, 0, sizeof *d);
      memcpy(d->pattern, pattern, sizeof pattern);
      memcpy(d->pattern_known, known, sizeof known);
    }
    regs_reset(&d->regs);
    regs_commit(dir, -NEVER);
    d->flush_done = NEVER;
    d->commit_cycle = -NEVER;
  }
  memset(globals, 0, sizeof globals);
  for (index = 0; index < 32; index++) {
    status[0][index].first = status[1][index].first = NEVER;
    status[0][index].last = status[1][index].last = NEVER;
    status[0][index].maybe = status[1][index].maybe = NEVER;
    status[0][index].first_sure = status[1][index].first_sure = NEVER;
    status[0][index].waiting = status[1][index].waiting = 0;
  }
  irq_enable[0] = irq_enable[1] = 0;
  for (index = 0; index < GROUPS; index++)
    if (group_end[index] == NEVER) group_end[index] = cycle;
  settle_group[0] = group_new();
  settle_group[1] = group_new();
  update_busy = 0;
  update_pending_set = -1;
  updates_done = 0;
  now = cycle;
}

/* Sets */
static int open_sets(direction_t *d) {
  int index;
  int count = 0;
  for (index = 0; index < SETS_MAX; index++)
    if (d->sets[index].used && !d->sets[index].forgotten && d->sets[index].state == SET_OPEN)
      count++;
  return count;
}

static int newer(int a, int b) { return a != b && ((a - b) & 0xFFFF) < 0x8000; }

static void note_closed(direction_t *d, int index) {
  if (!d->last_closed_valid || newer(index, d->last_closed)) d->last_closed = index;
  d->last_closed_valid = 1;
}

static int members_of(const set_t *set) {
  int line;
  int count = 0;
  for (line = 0; line < GMB_VEC_LINES; line++)
    if (set->members[line]) count++;
  return count;
}

static void set_free(set_t *set) {
  int line;
  for (line = 0; line < GMB_VEC_LINES; line++) {
    if (set->members[line]) {
      free(set->members[line]->re);
      free(set->members[line]->im);
      free(set->members[line]);
    }
    free(set->err_re[line]);
    free(set->err_im[line]);
  }
  memset(set, 0, sizeof *set);
}

static void set_close(int dir, set_t *set, long long cycle) {
  int line;
  if (set->state != SET_OPEN) return;
  set->state = SET_CLOSED;
  for (line = 0; line < GMB_VEC_LINES; line++)
    if (((set->cfg.vec_mask >> line) & 1) && !set->members[line])
      line_event(dir, KIND_MISSING, line, cycle);
  note_closed(&dirs[dir], set->index);
  if (members_of(set) == 0) set_free(set);
}

static void advance(int dir, long long cycle) {
  direction_t *d = &dirs[dir];
  int index;
  for (index = 0; index < SETS_MAX; index++) {
    set_t *set = &d->sets[index];
    long long due;
    if (!set->used || set->forgotten || set->state != SET_OPEN) continue;
    if (set->due_history != d->history_count) {
      set->due = timeout_cycle(dir, set->open_cycle, set->open_cycle);
      set->due_history = d->history_count;
    }
    due = set->due;
    if (due <= cycle) set_close(dir, set, due);
  }
  if (cycle > now) now = cycle;
}

static set_t *set_find(direction_t *d, int index) {
  int slot;
  for (slot = 0; slot < SETS_MAX; slot++)
    if (d->sets[slot].used && !d->sets[slot].forgotten && d->sets[slot].index == index)
      return &d->sets[slot];
  return NULL;
}

static set_t *set_open(int dir, int index, long long cycle, const regs_t *cfg) {
  direction_t *d = &dirs[dir];
  int slot;
  if (open_sets(d) >= OPEN_SETS) complain("%s", "a fifth set opened", cycle);
  for (slot = 0; slot < SETS_MAX; slot++) {
    set_t *set = &d->sets[slot];
    if (set->used) continue;
    memset(set, 0, sizeof *set);
    set->used = 1;
    set->index = index;
    set->open_cycle = cycle;
    set->cfg = *cfg;
    set->state = SET_OPEN;
    return set;
  }
  complain("%s", "set table of the model overflowed", cycle);
  return NULL;
}

/* Line of a member whose output has begun and not ended, else -1 */
static int sending_line(int dir, long long cycle) {
  const symbol_t *symbol = dirs[dir].head;
  if (symbol && symbol->begun && symbol->member && symbol->out_first <= cycle) return symbol->line;
  return -1;
}

static int set_slot(direction_t *d, const set_t *set) { return (int)(set - d->sets); }

/* Queue */
static void queue_append(direction_t *d, symbol_t *symbol) {
  symbol->next = NULL;
  if (d->tail)
    d->tail->next = symbol;
  else
    d->head = symbol;
  d->tail = symbol;
}

static void queue_remove(direction_t *d, symbol_t *symbol) {
  symbol_t **link = &d->head;
  symbol_t *previous = NULL;
  while (*link && *link != symbol) {
    previous = *link;
    link = &(*link)->next;
  }
  if (!*link) return;
  *link = symbol->next;
  if (d->tail == symbol) d->tail = previous;
  symbol->next = NULL;
}

static symbol_t *queue_waiting(direction_t *d) {
  symbol_t *symbol = d->head;
  while (symbol && symbol->begun) symbol = symbol->next;
  return symbol;
}

/* Storage */

/* Entries surely given back by cycle, behind no entry of their line that may be held */
static void stored_prune(direction_t *d, long long cycle) {
  int older_maybe[GMB_VEC_LINES] = {0};
  int index;
  int kept = 0;
  for (index = 0; index < d->stored_count; index++) {
    stored_t *entry = &d->stored[index];
    int maybe = entry->symbol || cycle <= entry->high + FREE_SPREAD;
    if (!maybe && !older_maybe[entry->line]) continue;
    older_maybe[entry->line] |= maybe;
    d->stored[kept++] = *entry;
  }
  d->stored_count = kept;
}

static void stored_add(direction_t *d, symbol_t *symbol, long long cycle) {
  stored_t *entry;
  stored_prune(d, cycle);
  if (d->stored_count == STORED_MAX) {
    complain("%s", "storage list of the model overflowed", cycle);
    memmove(&d->stored[0], &d->stored[1], sizeof d->stored[0] * (STORED_MAX - 1));
    d->stored_count--;
  }
  entry = &d->stored[d->stored_count++];
  entry->line = symbol->line;
  entry->tones = symbol->tones;
  entry->symbol = symbol;
  entry->low = NEVER;
  entry->high = NEVER;
}

/* Symbol whose last read gives back the storage of symbol, or NULL while its set is open */
static const symbol_t *releaser_of(direction_t *d, const symbol_t *symbol) {
  const set_t *set;
  const symbol_t *last = NULL;
  int line;
  if (!symbol->member) return symbol;
  set = &d->sets[symbol->set];
  if (set->state == SET_OPEN) return NULL;
  for (line = 0; line < GMB_VEC_LINES; line++)
    if (set->members[line] && (!last || set->members[line]->last > last->last))
      last = set->members[line];
  return last;
}

/* Earliest give-back of a releaser from its arrival alone: the matrix takes it after its
   last tone and reads one tone every two cycles */
static long long release_after_arrival(const symbol_t *releaser) {
  return releaser->last + 1 + 2LL * (releaser->tones - 1) + FREE_DELAY;
}

/* Give-back window of a symbol whose releaser has not ended, with the output progress of
   the symbol being sent (tones sent before cycle, and the cycle its last tone was shown) */
static void stored_live_window(direction_t *d, const symbol_t *symbol, long long cycle,
                               int out_sent, long long out_last_shown, long long *low,
                               long long *high) {
  const symbol_t *releaser = releaser_of(d, symbol);
  int last_tone;
  *low = NEVER;
  *high = NEVER;
  if (!releaser) return;
  last_tone = releaser->tones - 1;
  if (!releaser->begun) {
    /* A short symbol can be read whole before its first tone is shown */
    if (last_tone < READ_AHEAD) *low = release_after_arrival(releaser);
    return;
  }
  if (last_tone >= READ_AHEAD)
    *low = out_sent > last_tone - READ_AHEAD ? cycle - 1 : cycle + 2;
  else
    *low = cycle - 1;
  if (*low < release_after_arrival(releaser)) *low = release_after_arrival(releaser);
  if (out_last_shown > 0) *high = out_last_shown - FREE_BEFORE_SHOWN;
}

/* Once the releaser has been sent, every symbol it gives back gets its window */
static void stored_release(direction_t *d, const symbol_t *releaser, long long low,
                           long long high) {
  int index;
  for (index = 0; index < d->stored_count; index++) {
    stored_t *entry = &d->stored[index];
    if (!entry->symbol || releaser_of(d, entry->symbol) != releaser) continue;
    entry->symbol = NULL;
    entry->low = low;
    entry->high = high;
  }
}

/* Slots and area of line held in cycle, surely and possibly. Slots are counted as given
   back at the releasing read alone (sure) and in the line's oldest-first order (maybe); the
   area is always given back oldest first. Entries surely given back are dropped. */
static void stored_measure(direction_t *d, long long cycle, int line, int out_sent,
                           long long out_last_shown, int *slots_sure, int *slots_maybe,
                           int *area_sure, int *area_maybe) {
  int older_sure[GMB_VEC_LINES] = {0};
  int older_maybe[GMB_VEC_LINES] = {0};
  int index;
  int kept = 0;
  *slots_sure = *slots_maybe = *area_sure = *area_maybe = 0;
  for (index = 0; index < d->stored_count; index++) {
    stored_t *entry = &d->stored[index];
    long long low = entry->low;
    long long high = entry->high;
    int sure;
    int maybe;
    if (entry->symbol)
      stored_live_window(d, entry->symbol, cycle, out_sent, out_last_shown, &low, &high);
    sure = cycle + 1 < low;
    maybe = cycle <= high + FREE_SPREAD;
    if (!maybe && !older_maybe[entry->line] && !entry->symbol) continue;
    *slots_sure += sure;
    *slots_maybe += maybe || older_maybe[entry->line];
    older_sure[entry->line] |= sure;
    older_maybe[entry->line] |= maybe;
    if (entry->line == line) {
      if (older_sure[line]) *area_sure += entry->tones;
      if (older_maybe[line]) *area_maybe += entry->tones;
    }
    d->stored[kept++] = *entry;
  }
  d->stored_count = kept;
}

static void sync_step(const direction_t *d, int index, int *phase, int *count);
static set_t *set_maybe_taken(direction_t *d, long long cycle);

/* A flush that drops the first member of a set the matrix may have taken keeps the
   outcome in which it was taken beside the model's own, in which it was not */
static void flush_taken(int dir, set_t *set) {
  direction_t *d = &dirs[dir];
  taken_t *taken = &d->taken;
  int phase;
  int count;
  sync_step(d, set->index, &phase, &count);
  memset(taken, 0, sizeof *taken);
  taken->valid = 1;
  taken->ref_index = set->index;
  taken->ref_phase = phase;
  taken->ref_count = count;
  if (dir == GMB_VEC_DIR_DS && d->regs.sync_period != 0 && phase == 0) {
    taken->entry_valid = 1;
    taken->entry_count = count;
    taken->entry_complete = set->state == SET_COMPLETE;
    taken->entry_cfg = set->cfg;
  }
  if (tracing())
    printf("VEC TRACE: %s flush drops set 0x%04X that may have left, phase %d count %d\n",
           dir ? "ds" : "us", set->index, phase, count);
}

/* Flush: every stored symbol that has not begun is dropped */
static void flush_drop(int dir, long long cycle) {
  direction_t *d = &dirs[dir];
  symbol_t *symbol = d->head;
  set_t *maybe_taken = set_maybe_taken(d, d->flush_cmd + FLUSH_REACH);
  int index;

  if (maybe_taken) flush_taken(dir, maybe_taken);
  d->stored_count = 0;
  while (symbol) {
    symbol_t *next = symbol->next;
    if (!symbol->begun) {
      queue_remove(d, symbol);
      counter_event(&d->flush_drop, cycle);
      if (symbol->member && symbol->set >= 0) {
        /* The set keeps the data, because a member still being sent reads it */
        d->sets[symbol->set].ended++;
        d->sets[symbol->set].dropped = 1;
      } else {
        free(symbol->re);
        free(symbol->im);
        free(symbol);
      }
    }
    symbol = next;
  }
  for (index = 0; index < SETS_MAX; index++) {
    set_t *set = &d->sets[index];
    if (!set->used) continue;

    /* A sync set that lost a member makes no update and holds back no later one */
    if (dir == GMB_VEC_DIR_US && set->dropped && update_pending_set == index) {
      update_pending_set = -1;
      update_busy = 0;
      update_context.valid = 0;
      group_close(update_group, cycle);
    }
    set->forgotten = 1;
    if (set->state == SET_OPEN) set->state = SET_CLOSED;
    if (set->ended >= members_of(set)) set_free(set);
  }
  d->last_closed_valid = 0;
  d->flush_busy = 0;
  d->flush_done = cycle;

  /* The symbol arriving at the drop is counted now. Where no stall showed one, a symbol
     that may still be arriving is a possible count until the next symbol ends. */
  if (d->arriving_valid) {
    counter_event(&d->flush_drop, cycle);
  } else {
    d->flush_drop.maybe++;
    d->arriving_unknown = 1;
  }
  status_event(1, IRQ2_FLUSH_DONE + dir, cycle);
}

/* Input symbols */
int gmb_vec_m_in_symbol(int dir, long long first_cycle, long long last_cycle, int line, int tuser,
                        int tones, const int *re, const int *im) {
  direction_t *d = &dirs[dir & 1];
  const regs_t *regs;
  symbol_t *symbol;
  set_t *set;
  int verdict = GMB_VEC_SYM_PASS;
  int seq = tuser & 0xFFFF;
  int index;
  int vectored;
  int stored;
  int width = dir ? 16 : 32;
  int tone;

  dir &= 1;
  line &= 3;
  advance(dir, last_cycle - 1);

  /* The input stalls from the second cycle after the FLUSH write until the drop, so a tone
     taken after that shows that the drop has come. A new symbol is judged after it. */
  if (d->flush_busy && last_cycle >= d->flush_cmd + 2) {
    flush_drop(dir, first_cycle >= d->flush_cmd + 2 ? first_cycle : last_cycle);
    d->flush_inferred = 1;
    if (tracing())
      printf("VEC TRACE @%lld: %s flush drop inferred from the input\n", d->flush_done,
             dir ? "ds" : "us");
  }

  /* Flushed on arrival */
  if (d->arriving_unknown) {
    d->arriving_unknown = 0;
    if (d->flush_drop.maybe > 0) d->flush_drop.maybe--;
  }
  if (first_cycle <= d->flush_cmd + 1 && first_cycle < d->flush_done &&
      last_cycle >= d->flush_done) {
    if (!d->arriving_valid || d->arriving_first != first_cycle)
      counter_event(&d->flush_drop, d->flush_done);
    d->arriving_valid = 0;
    if (tracing())
      printf("VEC TRACE @%lld: %s in line %d tuser 0x%X flushed\n", last_cycle, dir ? "ds" : "us",
             line, tuser);
    return GMB_VEC_SYM_FLUSHED;
  }
  d->arriving_valid = 0;

  stored = tones > GMB_VEC_TONES_MAX ? GMB_VEC_TONES_MAX : tones;
  symbol = calloc(1, sizeof *symbol);
  symbol->re = malloc(sizeof(int32_t) * GMB_VEC_TONES_MAX);
  symbol->im = malloc(sizeof(int32_t) * GMB_VEC_TONES_MAX);
  for (tone = 0; tone < stored; tone++) {
    symbol->re[tone] = (int32_t)vec_sat(re[tone], width);
    symbol->im[tone] = (int32_t)vec_sat(im[tone], width);
  }
  symbol->line = line;
  symbol->tuser = tuser;
  symbol->tones = stored;
  symbol->taken = tones;
  symbol->first = first_cycle;
  symbol->last = last_cycle;
  symbol->set = -1;

  regs = regs_at(dir, first_cycle);
  index = (seq - regs->set_offset[line]) & 0xFFFF;
  set = set_find(d, index);

  /* An open set judges the line by the mask it captured, so a line that has just left the
     mask still joins the sets opened before, and a line that has just joined does not */
  if (set && set->state == SET_OPEN)
    vectored = (set->cfg.vec_mask >> line) & 1;
  else
    vectored = (regs->vec_mask >> line) & 1;
  if (dir == GMB_VEC_DIR_US && ((tuser >> 20) & 1)) vectored = 0;

  if (vectored) {
    if (set && (set->state != SET_OPEN || set->members[line])) {
      verdict = GMB_VEC_SYM_LATE;
    } else if (!set && d->last_closed_valid && !newer(index, d->last_closed)) {
      verdict = GMB_VEC_SYM_LATE;
    } else {
      if (!set) {
        set = set_open(dir, index, first_cycle, regs);
        if (set) {
          long long due = timeout_cycle(dir, first_cycle, first_cycle);
          if (due < last_cycle) {
            set_close(dir, set, due);
            verdict = GMB_VEC_SYM_LATE;
            set = NULL;
          }
        }
      }
      if (set && verdict == GMB_VEC_SYM_PASS) {
        if (tones != (1 << (set->cfg.log2n - 1))) {
          verdict = GMB_VEC_SYM_SIZE;
        } else {
          verdict = GMB_VEC_SYM_MEMBER;
          symbol->member = 1;
          symbol->set = set_slot(d, set);
          set->members[line] = symbol;
          set->present |= 1 << line;
          if ((set->present & set->cfg.vec_mask) == set->cfg.vec_mask)
            set->state = SET_COMPLETE;
        }
      }
    }
  }

  if (verdict == GMB_VEC_SYM_LATE) line_event(dir, KIND_LATE, line, last_cycle);
  if (verdict == GMB_VEC_SYM_SIZE || tones > GMB_VEC_TONES_MAX)
    line_event(dir, KIND_SIZE, line, last_cycle);

  queue_append(d, symbol);
  stored_add(d, symbol, last_cycle);
  advance(dir, last_cycle);
  if (tracing())
    printf("VEC TRACE @%lld: %s in line %d seq 0x%04X set 0x%04X tones %d verdict %d, %d open\n",
           last_cycle, dir ? "ds" : "us", line, seq, index, tones, verdict, open_sets(d));
  return verdict;
}

/* Stalls of the input */

/* Whether the stalled tone surely or possibly finds no room in cycle */
static void stall_full(int dir, long long cycle, int line, int tuser, long long first_cycle,
                       int tones_taken, int out_sent, long long out_last_shown, int *sure,
                       int *maybe) {
  direction_t *d = &dirs[dir];
  int slots_sure;
  int slots_maybe;
  int area_sure;
  int area_maybe;

  stored_measure(d, cycle, line, out_sent, out_last_shown, &slots_sure, &slots_maybe, &area_sure,
                 &area_maybe);
  area_sure += tones_taken;
  area_maybe += tones_taken;
  *sure = area_sure >= AREA_TONES;
  *maybe = area_maybe >= AREA_TONES;
  if (tracing())
    printf("VEC TRACE @%lld: %s stall line %d taken %d, area %d to %d, slots %d to %d, %d open\n",
           cycle, dir ? "ds" : "us", line, tones_taken, area_sure, area_maybe, slots_sure,
           slots_maybe, open_sets(d));
  if (tones_taken == 0) {
    const regs_t *regs = regs_at(dir, first_cycle);
    int index = ((tuser & 0xFFFF) - regs->set_offset[line]) & 0xFFFF;
    *sure |= slots_sure >= QUEUE_SYMBOLS;
    *maybe |= slots_maybe >= QUEUE_SYMBOLS;
    if (((regs->vec_mask >> line) & 1) && !set_find(d, index) && open_sets(d) >= OPEN_SETS)
      *sure = *maybe = 1;
  }
}

int gmb_vec_m_in_stall(int dir, long long cycle, int line, int tuser, long long first_cycle,
                       int tones_taken, int out_sent, long long out_last_shown) {
  direction_t *d = &dirs[dir & 1];
  symbol_t *head;
  set_t *set;
  int sure;
  int maybe;

  dir &= 1;
  line &= 3;
  advance(dir, cycle);
  d->stall_on = 1;
  d->stall_start = cycle;
  d->stall_end = NEVER;
  d->stall_line = line;
  d->stall_tuser = tuser;
  d->stall_first = first_cycle;
  d->stall_taken = tones_taken;
  if (d->flush_busy) {
    if (tones_taken > 0) {
      d->arriving_valid = 1;
      d->arriving_first = first_cycle;
    }
    return 0;
  }
  head = queue_waiting(d);
  if (!head || !head->member) return 0;
  set = &d->sets[head->set];
  if (set->state != SET_OPEN) return 0;

  stall_full(dir, cycle, line, tuser, first_cycle, tones_taken, out_sent, out_last_shown, &sure,
             &maybe);
  if (sure) {
    set_close(dir, set, cycle);
    return 1;
  }
  if (maybe) {
    set->stall_unsure = 1;
    return 2;
  }
  return 0;
}

void gmb_vec_m_in_stall_end(int dir, long long cycle) {
  direction_t *d = &dirs[dir & 1];
  if (d->stall_on && d->stall_end == NEVER) d->stall_end = cycle;
}

/* The head moves on when the matrix takes the symbol that begun shows. While the input
   stays stalled for room, a new head that is a member of an open set closes it too. */
static void stall_rejudge(int dir, const symbol_t *begun, long long cycle) {
  direction_t *d = &dirs[dir];
  symbol_t *head = queue_waiting(d);
  set_t *set;
  long long moved_latest = cycle - TAKE_LEAD;
  long long moved_earliest = begun->last + 1;
  long long held_until = moved_latest;
  long long stalled_last;
  long long point;
  int sure = 0;
  int maybe = 0;

  if (!d->stall_on || d->flush_busy) return;
  if (!head || !head->member) return;
  set = &d->sets[head->set];
  if (set->state != SET_OPEN) return;

  /* The new head is surely the head from the latest take of begun until its last read,
     which a symbol longer than the read-ahead cannot reach before its first tone is sent */
  if (begun->tones - 1 >= READ_AHEAD)
    held_until = cycle + 2LL * (begun->tones - 1 - READ_AHEAD) + 2;
  stalled_last = d->stall_end == NEVER ? cycle : d->stall_end - 1;
  if (stalled_last > cycle) stalled_last = cycle;

  /* Earliest possible moment first, because the storage list forgets what it sees given back */
  point = moved_earliest > d->stall_start ? moved_earliest : d->stall_start;
  if (point <= stalled_last)
    stall_full(dir, point, d->stall_line, d->stall_tuser, d->stall_first, d->stall_taken, 0, 0,
               &sure, &maybe);
  if (!maybe) return;
  point = stalled_last < held_until - 1 ? stalled_last : held_until - 1;
  sure = 0;
  if (point >= moved_latest && point >= d->stall_start) {
    int maybe_late;
    stall_full(dir, point, d->stall_line, d->stall_tuser, d->stall_first, d->stall_taken, 0, 0,
               &sure, &maybe_late);
  }
  if (tracing())
    printf("VEC TRACE @%lld: %s stall goes on to head line %d set 0x%04X, %s\n", cycle,
           dir ? "ds" : "us", head->line, set->index, sure ? "closed" : "may close");
  if (sure) set_close(dir, set, point);
  else set->stall_unsure = 1;
}

/* Phase and count a set of index would get from the reference */
static void sync_step(const direction_t *d, int index, int *phase, int *count) {
  int period = d->regs.sync_period;
  int total = d->ref_phase + ((index - d->ref_index) & 0xFFFF);
  *phase = d->ref_phase;
  *count = d->ref_count;
  if (period == 0) return;
  *phase = total % period;
  *count = (d->ref_count + total / period) & 0xFFFF;
}

static void table_write(direction_t *d, int count, int complete, const regs_t *cfg) {
  sync_entry_t *entry = &d->table[d->table_next];
  entry->valid = 1;
  entry->count = count;
  entry->complete = complete;
  entry->cfg = *cfg;
  d->table_next = (d->table_next + 1) % SYNC_TABLE;
}

/* Sync reference, moved by every set that leaves with a member. taken is the latest cycle
   in which the matrix can have taken the first member. A SYNC_COUNT commit after that
   cycle came after the leave, so the set steps from the reference before it and the
   commit then stands. */
static void sync_leave(int dir, set_t *set, long long taken, long long cycle) {
  direction_t *d = &dirs[dir];
  int period = d->regs.sync_period;
  int committed_index = d->ref_index;
  int committed_phase = d->ref_phase;
  int committed_count = d->ref_count;
  int after_commit = d->commit_cycle > taken;
  int phase;
  int count;

  if (after_commit) {
    d->ref_index = d->before_index;
    d->ref_phase = d->before_phase;
    d->ref_count = d->before_count;
  }
  sync_step(d, set->index, &phase, &count);
  d->ref_index = set->index;
  d->ref_phase = phase;
  d->ref_count = count;
  set->sync = period != 0 && phase == 0;
  set->count = count;
  if (after_commit) {
    d->ref_index = committed_index;
    d->ref_phase = committed_phase;
    d->ref_count = committed_count;
  }

  /* Both outcomes of an earlier flush give this set the same step */
  d->taken.valid = 0;
  if (tracing())
    printf("VEC TRACE @%lld: %s set 0x%04X leaves, phase %d count %d, %s, update %s\n", taken,
           dir ? "ds" : "us", set->index, phase, count,
           set->state == SET_COMPLETE ? "complete" : "incomplete", update_busy ? "busy" : "idle");
  if (!set->sync) return;

  d->sync_sets++;
  d->last_sync_count = count;
  d->last_sync_complete = set->state == SET_COMPLETE;
  if (dir == GMB_VEC_DIR_US) {
    if (update_busy) {
      set->skipped = 1;
      global_event(GLOBAL_SYNC_SKIP, cycle);
      status_event(1, IRQ2_SYNC_SKIP, cycle);
    } else if (set->state == SET_COMPLETE) {
      int line;
      if (update_pending_set >= 0)
        complain("%s", "a sync set left before the previous update was formed", cycle);
      update_busy = 1;
      update_group = group_new();
      update_pending_set = set_slot(d, set);
      for (line = 0; line < GMB_VEC_LINES; line++) {
        set->err_re[line] = calloc(GMB_VEC_TONES_MAX, sizeof(int32_t));
        set->err_im[line] = calloc(GMB_VEC_TONES_MAX, sizeof(int32_t));
      }
    }
  } else {
    table_write(d, count, set->state == SET_COMPLETE, &set->cfg);
  }
}

/* Set of the oldest symbol not shown, when the matrix may already have taken its first
   member: a member of a set that has closed and not left, arrived whole before cycle */
static set_t *set_maybe_taken(direction_t *d, long long cycle) {
  symbol_t *first = queue_waiting(d);
  set_t *set;
  if (!first || !first->member || first->last >= cycle) return NULL;
  set = &d->sets[first->set];
  if (set->left || set->state == SET_OPEN) return NULL;
  return set;
}

int gmb_vec_m_out_begin(int dir, long long cycle, int *line, int *tuser, int *tones) {
  direction_t *d = &dirs[dir & 1];
  symbol_t *head;
  int result = GMB_VEC_OUT_OK;
  long long taken = cycle - TAKE_LEAD;

  dir &= 1;
  advance(dir, taken);
  head = queue_waiting(d);
  *line = 0;
  *tuser = 0;
  *tones = 0;
  if (!head) return GMB_VEC_OUT_NONE;

  /* From the FLUSH write on, only a symbol shown by then may go on */
  if (d->flush_busy && cycle > d->flush_cmd) {
    complain("%s", "a symbol was first shown after the FLUSH write", cycle);
    return GMB_VEC_OUT_NONE;
  }
  if (head->member) {
    set_t *set = &d->sets[head->set];
    if (set->state == SET_OPEN) {
      if (!set->stall_unsure) result = GMB_VEC_OUT_EARLY;
      set_close(dir, set, taken);
    }
    if (!set->left) {
      set->left = 1;
      note_closed(d, set->index);
      sync_leave(dir, set, taken, taken);
    }
  }
  advance(dir, cycle);
  head->begun = 1;
  head->out_first = cycle;
  stall_rejudge(dir, head, cycle);
  if (tracing())
    printf("VEC TRACE @%lld: %s out line %d tuser 0x%X result %d\n", cycle, dir ? "ds" : "us",
           head->line, head->tuser, result);
  *line = head->line;
  *tuser = head->tuser;
  *tones = head->tones;
  return result;
}

/* Terms a member of line reads: columns of the mask with a member */
static int used_terms(const set_t *set, int line) {
  int term;
  int used = 0;
  for (term = 0; term < GMB_VEC_LINES - 1; term++) {
    int column = vec_term_line(line, term);
    if (((set->cfg.vec_mask >> column) & 1) && set->members[column]) used |= 1 << term;
  }
  return used;
}

/* Matrix output of one tone with one row */
static void matrix_tone(int dir, const set_t *set, int line, int tone, const int32_t *row,
                        int64_t *z_re, int64_t *z_im, int *clamped) {
  int width = dir ? 16 : 32;
  int64_t acc_re = 0;
  int64_t acc_im = 0;
  int64_t sum_re;
  int64_t sum_im;
  int term;
  const symbol_t *own = set->members[line];

  for (term = 0; term < GMB_VEC_LINES - 1; term++) {
    int column = vec_term_line(line, term);
    const symbol_t *other = set->members[column];
    int64_t y_re;
    int64_t y_im;
    if (!((set->cfg.vec_mask >> column) & 1) || !other) continue;
    y_re = other->re[tone];
    y_im = other->im[tone];
    acc_re += (int64_t)term_re(row, term) * y_re - (int64_t)term_im(row, term) * y_im;
    acc_im += (int64_t)term_re(row, term) * y_im + (int64_t)term_im(row, term) * y_re;
  }
  sum_re = own->re[tone] + ((acc_re + (1 << 13)) >> 14);
  sum_im = own->im[tone] + ((acc_im + (1 << 13)) >> 14);
  *z_re = vec_sat(sum_re, width);
  *z_im = vec_sat(sum_im, width);
  *clamped = *z_re != sum_re || *z_im != sum_im;
}

static void us_update(set_t *set, long long cycle);

int gmb_vec_m_out_end(int dir, long long first_cycle, long long last_cycle, long long last_shown,
                      const int *sent, const int *re_seen, const int *im_seen, int *re_expected,
                      int *im_expected) {
  direction_t *d = &dirs[dir & 1];
  symbol_t *symbol = d->head;
  set_t *set = NULL;
  int mismatches = 0;
  int tone;
  int width = dir ? 16 : 32;
  int releases;

  dir &= 1;
  advance(dir, last_cycle);
  if (!symbol || !symbol->begun) {
    complain("%s", "output symbol ended without a begin", last_cycle);
    return -1;
  }
  queue_remove(d, symbol);
  if (symbol->member) set = &d->sets[symbol->set];

  for (tone = 0; tone < symbol->tones; tone++) {
    int64_t z_re = symbol->re[tone];
    int64_t z_im = symbol->im[tone];
    int matched = 1;
    int in_band = set && tone >= set->cfg.band_lo && tone <= set->cfg.band_hi;

    if (in_band) {
      const cell_t *cell = &coef_cells[dir][tone * GMB_VEC_LINES + symbol->line];
      int list[HISTORY];
      int count;
      int pick;
      long long read_first = first_cycle + 2LL * tone - SLACK;
      long long read_last = last_cycle - 2LL * (symbol->tones - 1 - tone);
      long long credit = tone >= READ_AHEAD ? first_cycle + sent[tone - READ_AHEAD]
                                            : d->recent_sent[tone];

      /* A tone is read no earlier than the send of the tone 12 places before it */
      if (credit - 2 < read_first) read_first = credit - 2;
      int64_t best_re = 0;
      int64_t best_im = 0;
      int best_clamped = 0;
      static const int32_t zero_row[6];

      count = cell->count ? cell_candidates(cell, read_first, read_last, list) : 0;
      matched = 0;
      if (count == 0) {
        matrix_tone(dir, set, symbol->line, tone, zero_row, &best_re, &best_im, &best_clamped);
        matched = best_re == (int64_t)(int32_t)vec_sat(re_seen[tone], width) &&
                  best_im == (int64_t)(int32_t)vec_sat(im_seen[tone], width);
      }
      for (pick = count - 1; pick >= 0 && !matched; pick--) {
        int64_t try_re;
        int64_t try_im;
        int clamped;
        matrix_tone(dir, set, symbol->line, tone, cell->value[list[pick]], &try_re, &try_im,
                    &clamped);
        if (pick == count - 1) {
          best_re = try_re;
          best_im = try_im;
          best_clamped = clamped;
        }
        if (try_re == re_seen[tone] && try_im == im_seen[tone]) {
          best_re = try_re;
          best_im = try_im;
          best_clamped = clamped;
          matched = 1;
        }
      }
      {
        const order_t *order = &coef_order[dir][tone * GMB_VEC_LINES + symbol->line];
        int other;
        for (other = 0; other < order->alternatives && !matched; other++) {
          int64_t try_re;
          int64_t try_im;
          int clamped;
          matrix_tone(dir, set, symbol->line, tone, order->alternative[other], &try_re, &try_im,
                      &clamped);
          if (try_re == re_seen[tone] && try_im == im_seen[tone]) {
            coef_adopt(dir, tone * GMB_VEC_LINES + symbol->line, other, first_cycle + 2LL * tone);
            best_re = try_re;
            best_im = try_im;
            best_clamped = clamped;
            matched = 1;
          }
        }
      }
      if (trace_tone(tone) && dir == GMB_VEC_DIR_US) {
        const order_t *order = &coef_order[dir][tone * GMB_VEC_LINES + symbol->line];
        printf("VEC TRACE @%lld: us out tone %d line %d seen (%d,%d) matched %d, %d versions, "
               "%d other orders\n", first_cycle + 2LL * tone, tone, symbol->line, re_seen[tone],
               im_seen[tone], matched, count, order->alternatives);
      }
      z_re = best_re;
      z_im = best_im;
      if ((cell->known & used_terms(set, symbol->line)) != used_terms(set, symbol->line)) {
        int64_t high = ((int64_t)1 << (width - 1)) - 1;
        matched = 1;
        z_re = re_seen[tone];
        z_im = im_seen[tone];
        if (z_re == high || z_re == -high - 1 || z_im == high || z_im == -high - 1)
          line_event_maybe(dir, KIND_SAT, symbol->line, first_cycle + sent[tone]);
      } else if (best_clamped) {
        line_event(dir, KIND_SAT, symbol->line, first_cycle + sent[tone]);
      }
    } else {
      matched = z_re == re_seen[tone] && z_im == im_seen[tone];
    }
    re_expected[tone] = (int)z_re;
    im_expected[tone] = (int)z_im;
    if (!matched) mismatches++;

    /* Upstream sync errors from the tone as sent */
    if (in_band && dir == GMB_VEC_DIR_US && set->sync && set->err_re[symbol->line]) {
      const cell_t *diag = &diag_cells[tone * GMB_VEC_LINES + symbol->line];
      int64_t d_re = diag->count ? cell_newest(diag)[0] : 0;
      int64_t d_im = diag->count ? cell_newest(diag)[1] : 0;
      int x_re;
      int x_im;
      int64_t out_re = matched ? re_seen[tone] : z_re;
      int64_t out_im = matched ? im_seen[tone] : z_im;
      sync_point(dir, symbol->line, tone, set->count, &x_re, &x_im);
      set->err_re[symbol->line][tone] =
          (int32_t)vec_sat(out_re - (d_re * x_re - d_im * x_im), 32);
      set->err_im[symbol->line][tone] =
          (int32_t)vec_sat(out_im - (d_re * x_im + d_im * x_re), 32);
    }
  }

  /* Sends of the last tones, for the reads of the next symbol */
  for (tone = 0; tone < READ_AHEAD; tone++) {
    int from_end = READ_AHEAD - tone;
    d->recent_sent[tone] = from_end <= symbol->tones
                               ? first_cycle + sent[symbol->tones - from_end]
                               : d->recent_sent[tone + symbol->tones];
  }

  /* The last read of a non-member, or of the last member of a set, gives its storage back */
  releases = !set || (set->ended + 1 >= members_of(set) && set->state != SET_OPEN);
  if (releases) {
    int last_tone = symbol->tones - 1;
    long long low = release_after_arrival(symbol);
    long long high = (last_shown > 0 ? last_shown : last_cycle) - FREE_BEFORE_SHOWN;
    if (last_tone >= READ_AHEAD && first_cycle + sent[last_tone - READ_AHEAD] + 1 > low)
      low = first_cycle + sent[last_tone - READ_AHEAD] + 1;
    stored_release(d, symbol, low, high);
  }

  if (set) {
    set->ended++;
    if (set->ended >= members_of(set) && set->state != SET_OPEN) {
      if (dir == GMB_VEC_DIR_US && set->sync && !set->skipped && set->state == SET_COMPLETE &&
          !set->forgotten && update_pending_set == set_slot(d, set)) {
        update_formed = last_cycle;
        us_update(set, symbol->out_first);
        if (!update_busy) update_context.valid = 0;
      }
      set_free(set);
    }
  } else {
    free(symbol->re);
    free(symbol->im);
    free(symbol);
  }
  return mismatches;
}

/* A D write of line column at tone meets the running update: where it landed before the
   update reached that tone, the terms of column were formed with its reciprocal */
static void update_meets_diag(int column, int tone, int d_re, int d_im) {
  const regs_t *cfg = &update_context.cfg;
  int span = 1 << cfg->decim;
  int half = 1 << (cfg->log2n - 1);
  int adapt = cfg->adapt_mask & cfg->vec_mask;
  int r_re;
  int r_im;
  int r_exp;
  int r_valid;
  int term;
  int target;
  int row_line;

  if (!update_busy || !update_context.valid) return;
  if (tone < cfg->band_lo || tone > cfg->band_hi || tone >= half) return;
  if ((tone - cfg->band_lo) % span != 0) return;
  if (!((cfg->vec_mask >> column) & 1)) return;
  r_valid = gmb_vec_recip(d_re, d_im, &r_re, &r_im, &r_exp);

  for (target = tone; target < tone + span && target <= cfg->band_hi && target < GMB_VEC_TONES_MAX;
       target++) {
    for (row_line = 0; row_line < GMB_VEC_LINES; row_line++) {
      int row_index = target * GMB_VEC_LINES + row_line;
      order_t *order = &coef_order[GMB_VEC_DIR_US][row_index];
      cell_t *cell = &coef_cells[GMB_VEC_DIR_US][row_index];
      int position;
      int index;
      if (row_line == column || !((adapt >> row_line) & 1)) continue;
      term = vec_line_term(row_line, column);
      for (position = 0; position < order->count; position++) {
        row_op_t changed;
        int32_t other[6];
        if (order->ops[position].group != update_group) continue;
        changed = order->ops[position];
        changed.mask &= ~(1 << term);
        if (r_valid) {
          int64_t e_re = update_context.err_re[row_line][tone];
          int64_t e_im = update_context.err_im[row_line][tone];
          int x_re = update_context.x_re[column][tone];
          int x_im = update_context.x_im[column][tone];
          int64_t g_re = e_re * x_re + e_im * x_im;
          int64_t g_im = e_im * x_re - e_re * x_im;
          int shift = r_exp - 13 + cfg->step[row_line];
          changed.mask |= 1 << term;
          changed.value[2 * term] = vec_round_shift(g_re * r_re - g_im * r_im, shift);
          changed.value[2 * term + 1] = vec_round_shift(g_re * r_im + g_im * r_re, shift);
        }
        memcpy(other, order->base, sizeof other);
        for (index = 0; index < order->count; index++)
          op_apply(index == position ? &changed : &order->ops[index], other);
        if (cell->count) order_add(order, other, cell_newest(cell));
        break;
      }
    }
  }
}

/* Canceller row change at one update tone */
static void update_op(const regs_t *cfg, int row_line, int64_t e_re, int64_t e_im, const int *x_re,
                      const int *x_im, const int *r_re, const int *r_im, const int *r_exp,
                      const int *r_valid, row_op_t *op) {
  int term;
  memset(op, 0, sizeof *op);
  op->kind = OP_SUB;
  for (term = 0; term < GMB_VEC_LINES - 1; term++) {
    int column = vec_term_line(row_line, term);
    int64_t g_re;
    int64_t g_im;
    int shift;
    if (!((cfg->vec_mask >> column) & 1) || !r_valid[column]) continue;
    g_re = e_re * x_re[column] + e_im * x_im[column];
    g_im = e_im * x_re[column] - e_re * x_im[column];
    shift = r_exp[column] - 13 + cfg->step[row_line];
    op->mask |= 1 << term;
    op->value[2 * term] = vec_round_shift(g_re * r_re[column] - g_im * r_im[column], shift);
    op->value[2 * term + 1] = vec_round_shift(g_re * r_im[column] + g_im * r_re[column], shift);
  }
}

/* A D with other acceptance orders gives the row other outcomes, through the error of its
   own line or the reciprocal of a column */
static void update_variants(const regs_t *cfg, int row_line, int tone, int target,
                            const int32_t *before, int64_t e_re, int64_t e_im, const int *x_re,
                            const int *x_im, const int *r_re, const int *r_im, const int *r_exp,
                            const int *r_valid) {
  int row_index = target * GMB_VEC_LINES + row_line;
  order_t *order = &coef_order[GMB_VEC_DIR_US][row_index];
  const int32_t *after = cell_newest(&coef_cells[GMB_VEC_DIR_US][row_index]);
  const order_t *own = &diag_order[tone * GMB_VEC_LINES + row_line];
  const cell_t *own_cell = &diag_cells[tone * GMB_VEC_LINES + row_line];
  row_op_t op;
  int32_t world[6];
  int other;
  int column;

  for (other = 0; other < own->alternatives && own_cell->count; other++) {
    int64_t d_re = cell_newest(own_cell)[0];
    int64_t d_im = cell_newest(own_cell)[1];
    int64_t a_re = own->alternative[other][0];
    int64_t a_im = own->alternative[other][1];
    int x_own_re = x_re[row_line];
    int x_own_im = x_im[row_line];
    int64_t z_re = e_re + (d_re * x_own_re - d_im * x_own_im);
    int64_t z_im = e_im + (d_re * x_own_im + d_im * x_own_re);
    int64_t alt_re = vec_sat(z_re - (a_re * x_own_re - a_im * x_own_im), 32);
    int64_t alt_im = vec_sat(z_im - (a_re * x_own_im + a_im * x_own_re), 32);
    update_op(cfg, row_line, alt_re, alt_im, x_re, x_im, r_re, r_im, r_exp, r_valid, &op);
    memcpy(world, before, sizeof world);
    op_apply(&op, world);
    order_add(order, world, after);
  }
  for (column = 0; column < GMB_VEC_LINES; column++) {
    const order_t *source = &diag_order[tone * GMB_VEC_LINES + column];
    if (column == row_line) continue;
    for (other = 0; other < source->alternatives; other++) {
      int alt_re[GMB_VEC_LINES];
      int alt_im[GMB_VEC_LINES];
      int alt_exp[GMB_VEC_LINES];
      int alt_valid[GMB_VEC_LINES];
      memcpy(alt_re, r_re, sizeof alt_re);
      memcpy(alt_im, r_im, sizeof alt_im);
      memcpy(alt_exp, r_exp, sizeof alt_exp);
      memcpy(alt_valid, r_valid, sizeof alt_valid);
      alt_valid[column] = gmb_vec_recip(source->alternative[other][0], source->alternative[other][1],
                                        &alt_re[column], &alt_im[column], &alt_exp[column]);
      update_op(cfg, row_line, e_re, e_im, x_re, x_im, alt_re, alt_im, alt_exp, alt_valid, &op);
      memcpy(world, before, sizeof world);
      op_apply(&op, world);
      order_add(order, world, after);
    }
  }
}

/* Upstream update of one complete sync set */
static void us_update(set_t *set, long long cycle) {
  const regs_t *cfg = &set->cfg;
  int half = 1 << (cfg->log2n - 1);
  int last = cfg->band_hi < half - 1 ? cfg->band_hi : half - 1;
  int span = 1 << cfg->decim;
  int tone;
  int vec = cfg->vec_mask;
  int adapt = cfg->adapt_mask & vec;
  int unknown;

  update_pending_set = -1;
  update_context.valid = 1;
  update_context.cfg = *cfg;
  update_context.count = set->count;
  for (tone = cfg->band_lo; tone <= last; tone += span) {
    int r_re[GMB_VEC_LINES];
    int r_im[GMB_VEC_LINES];
    int r_exp[GMB_VEC_LINES];
    int r_valid[GMB_VEC_LINES];
    int x_re[GMB_VEC_LINES];
    int x_im[GMB_VEC_LINES];
    double e_re[GMB_VEC_LINES];
    double e_im[GMB_VEC_LINES];
    int line;
    int row_line;
    int target;
    int target_end = tone + span - 1;

    if (target_end > cfg->band_hi) target_end = cfg->band_hi;
    for (line = 0; line < GMB_VEC_LINES; line++) {
      const cell_t *diag = &diag_cells[tone * GMB_VEC_LINES + line];
      int d_re = diag->count ? cell_newest(diag)[0] : 0;
      int d_im = diag->count ? cell_newest(diag)[1] : 0;
      r_valid[line] = gmb_vec_recip(d_re, d_im, &r_re[line], &r_im[line], &r_exp[line]);
      if (trace_tone(tone)) {
        const order_t *order = &diag_order[tone * GMB_VEC_LINES + line];
        int other;
        printf("VEC TRACE @%lld: us update tone %d D%d (%d,%d) R (%d,%d) 2^-%d valid %d, %d other"
               " orders:", cycle, tone, line, d_re, d_im, r_re[line], r_im[line], r_exp[line],
               r_valid[line], order->alternatives);
        for (other = 0; other < order->alternatives; other++)
          printf(" (%d,%d)", order->alternative[other][0], order->alternative[other][1]);
        printf("\n");
      }
      sync_point(GMB_VEC_DIR_US, line, tone, set->count, &x_re[line], &x_im[line]);
      update_context.x_re[line][tone] = (int8_t)x_re[line];
      update_context.x_im[line][tone] = (int8_t)x_im[line];
      update_context.err_re[line][tone] = set->err_re[line] ? set->err_re[line][tone] : 0;
      update_context.err_im[line][tone] = set->err_im[line] ? set->err_im[line][tone] : 0;
      e_re[line] = set->err_re[line] ? set->err_re[line][tone] : 0;
      e_im[line] = set->err_im[line] ? set->err_im[line][tone] : 0;
    }

    /* A pattern byte or a D that was never written since power-up leaves every change it
       drives unknown, so those rows and estimates are no longer checked */
    unknown = 0;
    if (!dirs[GMB_VEC_DIR_US].pattern_known[tone]) unknown = 0xF;
    for (line = 0; line < GMB_VEC_LINES; line++)
      if (((vec >> line) & 1) && !diag_cells[tone * GMB_VEC_LINES + line].known)
        unknown |= 1 << line;

    for (target = tone; target <= target_end && target < GMB_VEC_TONES_MAX; target++) {
      for (row_line = 0; row_line < GMB_VEC_LINES; row_line++) {
        cell_t *cell = &coef_cells[GMB_VEC_DIR_US][target * GMB_VEC_LINES + row_line];
        row_op_t op;
        int32_t before[6];
        int64_t ei_re;
        int64_t ei_im;
        if (!((adapt >> row_line) & 1)) continue;
        if (cell->count)
          memcpy(before, cell_newest(cell), sizeof before);
        else
          memset(before, 0, sizeof before);
        ei_re = set->err_re[row_line][tone];
        ei_im = set->err_im[row_line][tone];
        update_op(cfg, row_line, ei_re, ei_im, x_re, x_im, r_re, r_im, r_exp, r_valid, &op);
        coef_op(GMB_VEC_DIR_US, row_line, target, &op, cycle, NEVER, update_group);
        if (unknown) cell->known &= ~op.mask;
        update_variants(cfg, row_line, tone, target, before, ei_re, ei_im, x_re, x_im, r_re, r_im,
                        r_exp, r_valid);
        if (trace_tone(target)) {
          const order_t *order = &coef_order[GMB_VEC_DIR_US][target * GMB_VEC_LINES + row_line];
          int other;
          printf("VEC TRACE @%lld: us update tone %d row %d e (%lld,%lld)", cycle, target,
                 row_line, (long long)ei_re, (long long)ei_im);
          trace_row("before", before);
          trace_row("after", cell_newest(cell));
          printf(", %d landing, %d other orders:", order->count, order->alternatives);
          for (other = 0; other < order->alternatives; other++)
            trace_row("or", order->alternative[other]);
          printf("\n");
        }
      }
      for (line = 0; line < GMB_VEC_LINES; line++) {
        int64_t g_re;
        int64_t g_im;
        int shift;
        if (!((vec >> line) & 1)) continue;
        g_re = (int64_t)set->err_re[line][tone] * x_re[line] +
               (int64_t)set->err_im[line][tone] * x_im[line];
        g_im = (int64_t)set->err_im[line][tone] * x_re[line] -
               (int64_t)set->err_re[line][tone] * x_im[line];
        shift = cfg->dstep[line];
        diag_change(line, target, OP_ADD32, (g_re + ((int64_t)1 << shift)) >> (shift + 1),
                    (g_im + ((int64_t)1 << shift)) >> (shift + 1), cycle, NEVER, update_group);
        if ((unknown >> line) & 1) diag_cells[target * GMB_VEC_LINES + line].known = 0;
      }
    }
    vec_d_us_tone(tone, target_end < GMB_VEC_TONES_MAX ? target_end : GMB_VEC_TONES_MAX - 1, vec,
                  adapt, cfg->step, cfg->dstep, e_re, e_im, x_re, x_im);
  }
}

/* Downstream report samples */
static int sample_rule(const sync_entry_t *entry, int ref_count, int err_age, int line,
                       int tone, int count) {
  if (!entry || ((ref_count - count) & 0xFFFF) > err_age) return GMB_VEC_ERR_DROP_AGE;
  if (!((entry->cfg.adapt_mask >> line) & 1)) return GMB_VEC_ERR_DROP_ADAPT;
  if (!entry->complete) return GMB_VEC_ERR_DROP_INCOMPLETE;
  if (tone < entry->cfg.band_lo || tone > entry->cfg.band_hi) return GMB_VEC_ERR_DROP_BAND;
  return GMB_VEC_ERR_APPLIED;
}

/* Precoder change of one applied sample. With unknown set, the rows it changes are left
   unknown, because the sample may not have been applied. */
static void sample_apply(const regs_t *cfg, long long cycle, int line, int tone, int count,
                         int e_re, int e_im, int unknown) {
  direction_t *d = &dirs[GMB_VEC_DIR_DS];
  int span = 1 << cfg->decim;
  int scale = d->regs.sync_scale;
  int shift = scale + 1 + cfg->step[line] - 14;
  int x_re[GMB_VEC_LINES];
  int x_im[GMB_VEC_LINES];
  int column;
  int target;
  for (column = 0; column < GMB_VEC_LINES; column++)
    sync_point(GMB_VEC_DIR_DS, column, tone, count, &x_re[column], &x_im[column]);
  for (target = tone;
       target < tone + span && target <= cfg->band_hi && target < GMB_VEC_TONES_MAX; target++) {
    cell_t *cell = &coef_cells[GMB_VEC_DIR_DS][target * GMB_VEC_LINES + line];
    row_op_t op;
    int term;
    memset(&op, 0, sizeof op);
    op.kind = OP_SUB;
    for (term = 0; term < GMB_VEC_LINES - 1; term++) {
      int j = vec_term_line(line, term);
      int64_t g_re;
      int64_t g_im;
      int64_t delta_re;
      int64_t delta_im;
      if (!((cfg->vec_mask >> j) & 1)) continue;
      g_re = (int64_t)e_re * x_re[j] + (int64_t)e_im * x_im[j];
      g_im = (int64_t)e_im * x_re[j] - (int64_t)e_re * x_im[j];
      if (shift <= 0) {
        delta_re = g_re * ((int64_t)1 << -shift);
        delta_im = g_im * ((int64_t)1 << -shift);
      } else {
        delta_re = vec_round_shift(g_re, shift);
        delta_im = vec_round_shift(g_im, shift);
      }
      op.mask |= 1 << term;
      op.value[2 * term] = delta_re;
      op.value[2 * term + 1] = delta_im;
    }
    coef_op(GMB_VEC_DIR_DS, line, target, &op, cycle, NEVER, settle_group[1]);
    if (unknown || !d->pattern_known[tone]) cell->known &= ~op.mask;
    if (!unknown)
      vec_d_ds_tone(target, target, line, cfg->vec_mask, cfg->step[line], scale, e_re, e_im, x_re,
                    x_im);
  }
}

static void sample_count(int verdict, int line, long long cycle) {
  direction_t *d = &dirs[GMB_VEC_DIR_DS];
  if (verdict == GMB_VEC_ERR_APPLIED) {
    counter_event_at(&globals[GLOBAL_APPLIED], cycle, NEVER);
    return;
  }
  counter_event_at(&globals[GLOBAL_DROP_AGE + verdict - 1], cycle, NEVER);
  counter_event_at(&d->counters[KIND_ERR_DROP][line], cycle, NEVER);
  status_event_at(1, line, cycle, NEVER);
}

static void sample_count_maybe(int verdict, int line, long long cycle) {
  direction_t *d = &dirs[GMB_VEC_DIR_DS];
  status_bit_t *entry = &status[1][line];
  if (verdict == GMB_VEC_ERR_APPLIED) {
    globals[GLOBAL_APPLIED].maybe++;
    return;
  }
  globals[GLOBAL_DROP_AGE + verdict - 1].maybe++;
  d->counters[KIND_ERR_DROP][line].maybe++;
  if (cycle < entry->maybe) entry->maybe = cycle;
}

int gmb_vec_m_err_sample(long long cycle, int line, int tuser, int data, int last) {
  direction_t *d = &dirs[GMB_VEC_DIR_DS];
  const taken_t *taken = &d->taken;
  int tone = tuser & 0xFFF;
  int count = (tuser >> 12) & 0xFFFF;
  int e_re = (int16_t)(data & 0xFFFF);
  int e_im = (int16_t)((data >> 16) & 0xFFFF);
  const sync_entry_t *entry = NULL;
  int back;
  int verdict;

  (void)last;
  line &= 3;
  advance(GMB_VEC_DIR_DS, cycle);
  for (back = 1; back <= SYNC_TABLE; back++) {
    const sync_entry_t *candidate = &d->table[(d->table_next - back + SYNC_TABLE) % SYNC_TABLE];
    if (candidate->valid && candidate->count == count) {
      entry = candidate;
      break;
    }
  }
  verdict = sample_rule(entry, d->ref_count, d->regs.err_age, line, tone, count);

  /* A sync set a flush dropped after the matrix may have taken it may have its own entry */
  if (taken->entry_valid && taken->entry_count == count) {
    sync_entry_t other_entry;
    int other;
    other_entry.valid = 1;
    other_entry.count = taken->entry_count;
    other_entry.complete = taken->entry_complete;
    other_entry.cfg = taken->entry_cfg;
    other = sample_rule(&other_entry, taken->valid ? taken->ref_count : d->ref_count,
                        d->regs.err_age, line, tone, count);
    if (other != verdict) {
      sample_count_maybe(verdict, line, cycle);
      sample_count_maybe(other, line, cycle);
      if (verdict == GMB_VEC_ERR_APPLIED)
        sample_apply(&entry->cfg, cycle, line, tone, count, e_re, e_im, 1);
      if (other == GMB_VEC_ERR_APPLIED)
        sample_apply(&other_entry.cfg, cycle, line, tone, count, e_re, e_im, 1);
      if (tracing())
        printf("VEC TRACE @%lld: sample line %d tone %d count %d is %d or %d\n", cycle, line,
               tone, count, verdict, other);
      return verdict;
    }
  }
  sample_count(verdict, line, cycle);
  if (verdict == GMB_VEC_ERR_APPLIED)
    sample_apply(&entry->cfg, cycle, line, tone, count, e_re, e_im, 0);
  return verdict;
}

/* Clears, applied at the command in the model's order */
static void clear_start(int dir, int all, int lines, long long cycle) {
  direction_t *d = &dirs[dir];
  int tone;
  int row_line;
  d->clear_busy = 1;
  d->clear_lines = all ? 0xF : lines;
  d->clear_cmd = cycle;
  d->clear_group = group_new();
  for (tone = 0; tone < GMB_VEC_TONES_MAX; tone++) {
    for (row_line = 0; row_line < GMB_VEC_LINES; row_line++) {
      cell_t *cell = &coef_cells[dir][tone * GMB_VEC_LINES + row_line];
      row_op_t op;
      int term;
      memset(&op, 0, sizeof op);
      op.kind = OP_SET;
      for (term = 0; term < GMB_VEC_LINES - 1; term++) {
        int column = vec_term_line(row_line, term);
        if (all || ((lines >> row_line) & 1) || ((lines >> column) & 1)) {
          op.mask |= 1 << term;
          cell->known |= 1 << term;
        }
      }
      if (op.mask) coef_op(dir, row_line, tone, &op, cycle, NEVER, d->clear_group);
      if (dir == GMB_VEC_DIR_US && (all || ((lines >> row_line) & 1))) {
        diag_change(row_line, tone, OP_SET, 0, 0, cycle, NEVER, d->clear_group);
        diag_cells[tone * GMB_VEC_LINES + row_line].known = 1;
      }
    }
  }
  vec_d_clear(dir, all, lines);
}

static void clear_finished(int dir, long long cycle) {
  direction_t *d = &dirs[dir];
  d->clear_busy = 0;
  group_close(d->clear_group, cycle);
  status_event(1, IRQ2_CLEAR_DONE + dir, cycle);
}

static int clear_certainly_busy(int dir, long long cycle) {
  return dirs[dir].clear_busy && cycle < dirs[dir].clear_cmd + CLEAR_CYCLES_MIN;
}

static void update_finished(long long cycle) {
  update_busy = 0;
  update_context.valid = 0;
  group_close(update_group, cycle);
  updates_done++;
  global_event(GLOBAL_SYNC_DONE, cycle);
  status_event(1, IRQ2_SYNC_DONE, cycle);
}

int gmb_vec_m_event(int kind, int dir, long long cycle) {
  direction_t *d = &dirs[dir & 1];
  int dir_index = dir & 1;
  int row;

  switch (kind) {
    case GMB_VEC_EV_UPDATE_DONE:
      if (tracing())
        printf("VEC TRACE @%lld: us update done seen, %s, set %s\n", cycle,
               update_busy ? "busy" : "idle", update_pending_set >= 0 ? "pending" : "formed");
      if (!update_busy) {
        return 1;
      }
      /* A short update can end while the last tones of the set's last member are still on
         their way out, so it is formed when that member ends */
      if (update_pending_set >= 0) {
        const set_t *set = &dirs[GMB_VEC_DIR_US].sets[update_pending_set];
        const symbol_t *last = NULL;
        int line;
        for (line = 0; line < GMB_VEC_LINES; line++)
          if (set->members[line] && (!last || set->members[line]->last > last->last))
            last = set->members[line];
        if (!last || !last->begun) {
          complain("%s", "update done before the last member of its sync set was shown", cycle);
          update_pending_set = -1;
        }
      }
      update_finished(cycle);
      return 0;
    case GMB_VEC_EV_CLEAR_DONE:
      if (!d->clear_busy) {
        return 1;
      }
      clear_finished(dir_index, cycle);
      return 0;
    case GMB_VEC_EV_FLUSH_DONE:
      if (!d->flush_busy) {
        if (d->flush_inferred) {
          d->flush_inferred = 0;
          return 0;
        }
        return 1;
      }
      flush_drop(dir_index, cycle);
      return 0;
    case GMB_VEC_EV_SETTLED:
      if (dir_index == GMB_VEC_DIR_DS) {
        int kind;
        int line;
        for (kind = GLOBAL_APPLIED; kind <= GLOBAL_DROP_BAND; kind++)
          counter_settle(&globals[kind], cycle);
        for (line = 0; line < GMB_VEC_LINES; line++)
          counter_settle(&d->counters[KIND_ERR_DROP][line], cycle);
        status_settle(cycle);
      }
      group_close(settle_group[dir_index], cycle);
      settle_group[dir_index] = group_new();
      for (row = 0; row < VEC_ROWS; row++) cell_settle(&coef_cells[dir_index][row], cycle + 200000);
      return 0;
    default:
      return 1;
  }
}

/* APB */
#define APB_OK 0

/* An update the testbench did not report ends where a read shows it has */
static void update_seen_done(long long cycle) {
  if (update_busy && update_pending_set < 0 && cycle > update_formed + SLACK) {
    if (tracing()) printf("VEC TRACE @%lld: us update end seen in a read\n", cycle);
    update_finished(cycle);
  }
}

#define APB_ERROR 1

typedef struct {
  int pslverr;
  int pslverr_either;
  uint32_t rdata;
  uint32_t rdata_alt;
  uint32_t dont_care;
  int range;
  int range_low;
  int range_high;
  int alt_valid;
  uint32_t accept[ALTERNATIVES];
  int accepts;
  int error_data_zero;
} response_t;

/* SYNC_INDEX (field 0), SYNC_PHASE (1) or SYNC_COUNT (2) read: the reference in use. The
   head's set may have left already, and after a flush that may have dropped a taken first
   member, a read that tells the outcomes apart settles them. */
static int sync_field(int field, int index, int phase, int count) {
  return field == 0 ? index : (field == 1 ? phase : count);
}

static void sync_read(int dir, int field, long long access, int prdata_seen,
                      response_t *response) {
  direction_t *d = &dirs[dir];
  taken_t *taken = &d->taken;
  set_t *leaving = set_maybe_taken(d, access);
  int own = sync_field(field, d->ref_index, d->ref_phase, d->ref_count);
  int seen = prdata_seen;

  response->rdata = (uint32_t)own;
  if (leaving) {
    int phase;
    int count;
    sync_step(d, leaving->index, &phase, &count);
    response->accept[response->accepts++] = (uint32_t)sync_field(field, leaving->index, phase,
                                                                 count);
  }
  if (!taken->valid) return;
  {
    int other = sync_field(field, taken->ref_index, taken->ref_phase, taken->ref_count);
    if (other == own) return;
    if (seen == other) {
      d->ref_index = taken->ref_index;
      d->ref_phase = taken->ref_phase;
      d->ref_count = taken->ref_count;
      if (taken->entry_valid)
        table_write(d, taken->entry_count, taken->entry_complete, &taken->entry_cfg);
      response->rdata = (uint32_t)other;
      memset(taken, 0, sizeof *taken);
    } else if (seen == own) {
      memset(taken, 0, sizeof *taken);
    } else {
      response->accept[response->accepts++] = (uint32_t)other;
    }
  }
}

static void read_counter(response_t *response, const counter_t *counter, long long cycle) {
  counter_range(counter, cycle, &response->range_low, &response->range_high);
  response->range = 1;
  response->rdata = (uint32_t)response->range_high;
}

static int global_access(long long setup, long long access, int write, int offset, uint32_t wdata,
                         int prdata_seen, response_t *response) {
  (void)setup;
  if (!write && ((offset == 0x0C && ((prdata_seen >> IRQ2_SYNC_DONE) & 1) &&
                  status[1][IRQ2_SYNC_DONE].first > access) ||
                 (offset == 0x2C && prdata_seen > globals[GLOBAL_SYNC_DONE].total)))
    update_seen_done(access - 1);
  if (offset == 0x00) {
    if (write) return APB_ERROR;
    response->rdata = 0x47565831u;
    return APB_OK;
  }
  if (offset == 0x04 || offset == 0x0C) {
    int word = offset == 0x0C;
    if (write) {
      status_clear(word, wdata, access);
    } else {
      uint32_t sure;
      uint32_t maybe;
      status_range(word, access, &sure, &maybe);
      response->rdata = maybe;
      response->dont_care = maybe & ~sure;
    }
    return APB_OK;
  }
  if (offset == 0x08 || offset == 0x10) {
    int word = offset == 0x10;
    uint32_t mask = word ? 0xFFFu : 0xFFFFFFFFu;
    if (write)
      irq_enable[word] = (int)(wdata & mask);
    else
      response->rdata = (uint32_t)irq_enable[word];
    return APB_OK;
  }
  if (offset >= 0x14 && offset <= 0x2C) {
    counter_t *counter = &globals[(offset - 0x14) / 4];
    if (write)
      counter_clear(counter, access);
    else
      read_counter(response, counter, access);
    return APB_OK;
  }
  return APB_ERROR;
}

static int pattern_word(direction_t *d, int write, uint32_t wdata, response_t *response) {
  int tone = d->pattern_addr & 0xFFF;
  if (write) {
    d->pattern[tone] = (uint8_t)(wdata & 0xFF);
    d->pattern_known[tone] = 1;
  } else {
    response->rdata = d->pattern[tone];
    if (!d->pattern_known[tone]) response->dont_care = 0xFF;
  }
  d->pattern_addr = (tone + 1) & 0xFFF;
  return APB_OK;
}

static int coef_word(int dir, long long setup, long long access, int write, uint32_t wdata,
                     int prdata_seen, response_t *response) {
  direction_t *d = &dirs[dir];
  int tone = d->coef_addr & 0xFFF;
  int row_line = (d->coef_addr >> 16) & 3;
  int column = (d->coef_addr >> 20) & 3;
  cell_t *cell = &coef_cells[dir][tone * GMB_VEC_LINES + row_line];
  int term;

  if (row_line == column) {
    if (!write) response->rdata = 0x00004000u;
    return APB_OK;
  }
  term = vec_line_term(row_line, column);
  if (write) {
    row_op_t op;
    memset(&op, 0, sizeof op);
    op.kind = OP_SET;
    op.mask = 1 << term;
    op.value[2 * term] = (int16_t)(wdata & 0xFFFF);
    op.value[2 * term + 1] = (int16_t)(wdata >> 16);
    coef_op(dir, row_line, tone, &op, setup, access, 0);
    cell->known |= 1 << term;
    vec_d_set_coef(dir, tone, row_line, column, op.value[2 * term] / VEC_Q14,
                   op.value[2 * term + 1] / VEC_Q14);
    return APB_OK;
  }
  if (!((cell->known >> term) & 1) || cell->count == 0) {
    response->dont_care = 0xFFFFFFFFu;
    return APB_OK;
  }
  {
    int list[HISTORY];
    int count = cell_candidates(cell, setup, access, list);
    const int32_t *newest = cell->value[list[count - 1]];
    if (tracing())
      printf("VEC TRACE @%lld: %s COEF_DATA read tone %d row %d column %d, %d versions, "
             "%d landing, %d other orders\n",
             access, dir ? "ds" : "us", tone, row_line, column, count,
             coef_order[dir][tone * GMB_VEC_LINES + row_line].count,
             coef_order[dir][tone * GMB_VEC_LINES + row_line].alternatives);
    const int32_t *oldest = cell->value[list[0]];
    response->rdata = (uint32_t)(term_re(newest, term) & 0xFFFF) |
                      ((uint32_t)(term_im(newest, term) & 0xFFFF) << 16);
    response->rdata_alt = (uint32_t)(term_re(oldest, term) & 0xFFFF) |
                          ((uint32_t)(term_im(oldest, term) & 0xFFFF) << 16);
    response->alt_valid = count > 1;
    if (count > 2) response->dont_care = 0xFFFFFFFFu;
    {
      order_t *order = &coef_order[dir][tone * GMB_VEC_LINES + row_line];
      int other;
      int main_match = (uint32_t)prdata_seen == response->rdata ||
                       (response->alt_valid && (uint32_t)prdata_seen == response->rdata_alt);
      int adopted = -1;
      for (other = 0; other < order->alternatives; other++) {
        uint32_t word = (uint32_t)(term_re(order->alternative[other], term) & 0xFFFF) |
                        ((uint32_t)(term_im(order->alternative[other], term) & 0xFFFF) << 16);
        if (response->accepts < ALTERNATIVES) response->accept[response->accepts++] = word;
        if (adopted < 0 && !main_match && response->dont_care == 0 &&
            (uint32_t)prdata_seen == word)
          adopted = other;
      }
      if (adopted >= 0)
        coef_seen_term(dir, tone * GMB_VEC_LINES + row_line, term, adopted, 0, access);
      else if (main_match && count == 1 && (uint32_t)prdata_seen == response->rdata)
        coef_seen_term(dir, tone * GMB_VEC_LINES + row_line, term, -1, 1, access);
    }
  }
  return APB_OK;
}

static void diag_snapshot(direction_t *d, const int32_t *value) {
  int r_re;
  int r_im;
  int r_exp;
  int valid = gmb_vec_recip(value[0], value[1], &r_re, &r_im, &r_exp);
  d->snap[0] = value[0];
  d->snap[1] = value[1];
  d->snap[2] = (r_re & 0xFFFF) | ((r_im & 0xFFFF) << 16);
  d->snap[3] = (r_exp & 0x3F) | (valid ? (int)0x80000000u : 0);
}

static int direction_access(int dir, long long setup, long long access, int write, int offset,
                            uint32_t wdata, int prdata_seen, int pslverr_seen,
                            response_t *response) {
  direction_t *d = &dirs[dir];
  regs_t *regs = &d->regs;
  int us = dir == GMB_VEC_DIR_US;
  int line = (offset >> 2) & 3;
  int config = 0;

  switch (offset) {
    case 0x000:
      if (!write) {
        response->error_data_zero = 1;
        return APB_ERROR;
      }
      if ((wdata & 0xF2) && d->clear_busy) {
        if (clear_certainly_busy(dir, access) || pslverr_seen) {
          response->pslverr_either = !clear_certainly_busy(dir, access);
          return APB_ERROR;
        }
        response->pslverr_either = 1;
        clear_finished(dir, access);
      }
      if ((wdata & 1) && !d->flush_busy) {
        d->flush_busy = 1;
        d->flush_inferred = 0;
        d->flush_cmd = access;
      }
      if (wdata & 0xF2) clear_start(dir, (wdata >> 1) & 1, (wdata >> 4) & 0xF, access);
      return APB_OK;
    case 0x004: {
      uint32_t value = 0;
      uint32_t unsure = 0;
      if (write) return APB_ERROR;
      if (us && !((prdata_seen >> 8) & 1)) update_seen_done(access - 1);
      if (d->flush_busy) {
        value |= 1;
        unsure |= 1;
      }
      if (d->clear_busy) {
        value |= 2 | ((uint32_t)d->clear_lines << 4);
        if (!clear_certainly_busy(dir, access)) unsure |= 2 | ((uint32_t)d->clear_lines << 4);
      }
      if (us && update_busy) {
        value |= 1u << 8;
        unsure |= 1u << 8;
      }
      response->rdata = value;
      response->dont_care = unsure;
      return APB_OK;
    }
    case 0x008:
      if (!write) {
        response->rdata = (uint32_t)regs->vec_mask;
        return APB_OK;
      }
      {
        int added = (int)(wdata & 0xF) & ~regs->vec_mask;
        if (d->clear_busy && (added & d->clear_lines)) {
          if (clear_certainly_busy(dir, access) || pslverr_seen) {
            response->pslverr_either = !clear_certainly_busy(dir, access);
            status_event(1, IRQ2_VEC_REFUSED + dir, access);
            return APB_ERROR;
          }
          response->pslverr_either = 1;
          clear_finished(dir, access);
        }
        regs->vec_mask = (int)(wdata & 0xF);
        config = 1;
      }
      break;
    case 0x00C:
      if (write)
        regs->adapt_mask = (int)(wdata & 0xF), config = 1;
      else
        response->rdata = (uint32_t)regs->adapt_mask;
      break;
    case 0x010:
      if (!write) {
        response->rdata = (uint32_t)regs->log2n;
        break;
      }
      if ((wdata & 0xF) < 9 || (wdata & 0xF) > 13) return APB_ERROR;
      regs->log2n = (int)(wdata & 0xF);
      config = 1;
      break;
    case 0x014:
      if (!write) {
        response->rdata = (uint32_t)regs->band_lo | ((uint32_t)regs->band_hi << 16);
        break;
      }
      if ((wdata & 0xFFF) > ((wdata >> 16) & 0xFFF)) return APB_ERROR;
      regs->band_lo = (int)(wdata & 0xFFF);
      regs->band_hi = (int)((wdata >> 16) & 0xFFF);
      config = 1;
      break;
    case 0x018:
      if (write)
        regs->set_timeout = (int)(wdata & 0xFFFFFF), config = 1;
      else
        response->rdata = (uint32_t)regs->set_timeout;
      break;
    case 0x01C:
      if (write)
        regs->sync_period = (int)(wdata & 0x1FF), config = 1;
      else
        response->rdata = (uint32_t)regs->sync_period;
      break;
    case 0x020:
      if (write)
        d->stage_index = (int)(wdata & 0xFFFF);
      else
        sync_read(dir, 0, access, prdata_seen, response);
      break;
    case 0x024:
      if (write)
        d->stage_phase = (int)(wdata & 0x1FF);
      else
        sync_read(dir, 1, access, prdata_seen, response);
      break;
    case 0x028:
      if (!write) {
        sync_read(dir, 2, access, prdata_seen, response);
        break;
      }
      if (d->stage_phase >= regs->sync_period) return APB_ERROR;
      d->before_index = d->ref_index;
      d->before_phase = d->ref_phase;
      d->before_count = d->ref_count;
      d->commit_cycle = access;
      d->ref_index = d->stage_index;
      d->ref_phase = d->stage_phase;
      d->ref_count = (int)(wdata & 0xFFFF);
      d->taken.valid = 0;
      break;
    case 0x02C:
      if (!write) {
        response->rdata = (uint32_t)regs->pilot_log2;
        break;
      }
      if ((wdata & 0xF) > 8) return APB_ERROR;
      regs->pilot_log2 = (int)(wdata & 0xF);
      config = 1;
      break;
    case 0x030:
      if (us) return APB_ERROR;
      if (write)
        regs->sync_scale = (int)(wdata & 0xF), config = 1;
      else
        response->rdata = (uint32_t)regs->sync_scale;
      break;
    case 0x034:
      if (write)
        regs->decim = (int)(wdata & 0x7), config = 1;
      else
        response->rdata = (uint32_t)regs->decim;
      break;
    case 0x038:
      if (us) return APB_ERROR;
      if (write)
        regs->err_age = (int)(wdata & 0xF), config = 1;
      else
        response->rdata = (uint32_t)regs->err_age;
      break;
    case 0x040:
    case 0x044:
    case 0x048:
    case 0x04C:
      if (write)
        regs->set_offset[line] = (int)(wdata & 0xFFFF), config = 1;
      else
        response->rdata = (uint32_t)regs->set_offset[line];
      break;
    case 0x050:
    case 0x054:
    case 0x058:
    case 0x05C:
      if (write) {
        regs->step[line] = (int)(wdata & 0xF);
        regs->dstep[line] = (int)((wdata >> 8) & 0xF);
        config = 1;
      } else {
        response->rdata = (uint32_t)regs->step[line] | ((uint32_t)regs->dstep[line] << 8);
        if (!us) {
          response->rdata_alt = (uint32_t)regs->step[line];
          response->alt_valid = 1;
        }
      }
      break;
    case 0x0B0:
      if (write)
        counter_clear(&d->flush_drop, access);
      else
        read_counter(response, &d->flush_drop, access);
      break;
    case 0x0C0:
      if (write)
        d->coef_addr = (int)(wdata & 0x330FFF);
      else
        response->rdata = (uint32_t)d->coef_addr;
      break;
    case 0x0C4:
      return coef_word(dir, setup, access, write, wdata, prdata_seen, response);
    case 0x0C8:
      if (write)
        d->pattern_addr = (int)(wdata & 0xFFF);
      else
        response->rdata = (uint32_t)d->pattern_addr;
      break;
    case 0x0CC:
      return pattern_word(d, write, wdata, response);
    case 0x0D0:
      if (!us) return APB_ERROR;
      if (write)
        d->diag_addr = (int)(wdata & 0x30FFF);
      else
        response->rdata = (uint32_t)d->diag_addr;
      break;
    case 0x0D4:
    case 0x0D8: {
      int tone = d->diag_addr & 0xFFF;
      int diag_line = (d->diag_addr >> 16) & 3;
      cell_t *cell = &diag_cells[tone * GMB_VEC_LINES + diag_line];
      if (!us) return APB_ERROR;
      if (write && offset == 0x0D4) {
        d->diag_stage_re = (int)wdata;
      } else if (write) {
        diag_change(diag_line, tone, OP_SET, d->diag_stage_re, (int32_t)wdata, setup, access, 0);
        update_meets_diag(diag_line, tone, d->diag_stage_re, (int32_t)wdata);
        cell->known = 1;
        vec_d_set_diag(diag_line, tone, d->diag_stage_re, (int32_t)wdata);
      } else if (offset == 0x0D8) {
        response->rdata = (uint32_t)d->snap[1];
        if (d->snap_unknown) response->dont_care = 0xFFFFFFFFu;
      } else {
        int list[HISTORY];
        int count;
        int pick;
        static const int32_t zero[6];
        d->snap_unknown = !cell->known;
        if (cell->count == 0) {
          diag_snapshot(d, zero);
          response->rdata = 0;
          response->dont_care = 0xFFFFFFFFu;
          break;
        }
        count = cell_candidates(cell, setup, access, list);
        diag_snapshot(d, cell->value[list[count - 1]]);
        response->rdata = (uint32_t)d->snap[0];
        {
          int matched = 0;
          int other;
          order_t *order = &diag_order[tone * GMB_VEC_LINES + diag_line];
          for (pick = 0; pick < count; pick++) {
            if ((uint32_t)cell->value[list[pick]][0] == (uint32_t)prdata_seen) {
              diag_snapshot(d, cell->value[list[pick]]);
              response->rdata = (uint32_t)d->snap[0];
              matched = 1;
            }
          }
          for (other = 0; other < order->alternatives && !matched; other++) {
            if ((uint32_t)order->alternative[other][0] != (uint32_t)prdata_seen) continue;
            diag_snapshot(d, order->alternative[other]);
            response->rdata = (uint32_t)d->snap[0];
            store_adopt(cell, order, other, access);
            matched = 1;
          }
        }
        if (!cell->known) response->dont_care = 0xFFFFFFFFu;
      }
      break;
    }
    case 0x0DC:
    case 0x0E0:
      if (!us || write) return APB_ERROR;
      response->rdata = (uint32_t)d->snap[offset == 0x0DC ? 2 : 3];
      if (d->snap_unknown) response->dont_care = 0xFFFFFFFFu;
      break;
    default:
      if (offset >= 0x060 && offset < 0x0B0) {
        int kind = (offset - 0x060) / 0x10;
        if (kind == KIND_ERR_DROP && us) return APB_ERROR;
        if (write) {
          counter_clear(&d->counters[kind][line], access);
        } else {
          read_counter(response, &d->counters[kind][line], access);
          if (kind == KIND_SAT && sending_line(dir, access) == line) {
            response->range_high += d->head->tones;
            if (response->range_high > 0xFFFF) response->range_high = 0xFFFF;
          }
        }
        break;
      }
      if (offset >= 0x100 && offset < 0x180) {
        int pilot_line = (offset - 0x100) / 0x20;
        int word = ((offset - 0x100) / 4) & 7;
        if (write)
          d->pilot[pilot_line][word] = wdata;
        else
          response->rdata = d->pilot[pilot_line][word];
        break;
      }
      return APB_ERROR;
  }
  if (config) regs_commit(dir, access);
  return APB_OK;
}

int gmb_vec_m_apb(long long setup_cycle, long long access_cycle, int write, int addr, int wdata,
                  int strb, int prdata_seen, int pslverr_seen, int *prdata_expected,
                  int *pslverr_expected) {
  response_t response;
  int error;
  int result = 0;
  int index;
  int address = addr & 0xFFFF;

  memset(&response, 0, sizeof response);
  advance(0, access_cycle - 1);
  advance(1, access_cycle - 1);

  if ((address & 3) || (write && (strb & 0xF) != 0xF))
    error = APB_ERROR;
  else if (address < 0x400)
    error = global_access(setup_cycle, access_cycle, write, address, (uint32_t)wdata, prdata_seen,
                          &response);
  else if (address < 0xC00)
    error = direction_access(address >= 0x800, setup_cycle, access_cycle, write, address & 0x3FF,
                             (uint32_t)wdata, prdata_seen, pslverr_seen, &response);
  else
    error = APB_ERROR;

  *pslverr_expected = error;
  *prdata_expected = error || write ? 0 : (int)response.rdata;
  if (!response.pslverr_either && (pslverr_seen != 0) != error) result |= 1;
  if (error && !write && response.error_data_zero && pslverr_seen && prdata_seen != 0) result |= 2;
  if (!write && !error && !pslverr_seen) {
    uint32_t seen = (uint32_t)prdata_seen;
    int good;
    if (response.range)
      good = (int)seen >= response.range_low && (int)seen <= response.range_high;
    else
      good = ((seen ^ response.rdata) & ~response.dont_care) == 0 ||
             (response.alt_valid && ((seen ^ response.rdata_alt) & ~response.dont_care) == 0);
    for (index = 0; index < response.accepts && !good; index++)
      good = ((seen ^ response.accept[index]) & ~response.dont_care) == 0;
    if (!good) result |= 2;
  }
  if (result) {
    printf("VEC MODEL @%lld: APB %s 0x%04X", access_cycle, write ? "write" : "read", address);
    if (write) printf(" data 0x%08X", (unsigned)wdata);
    printf(" saw pslverr %d prdata 0x%08X, expected pslverr %d prdata 0x%08X", pslverr_seen,
           (unsigned)prdata_seen, error, (unsigned)*prdata_expected);
    if (response.range) printf(" (a count from %d to %d)", response.range_low, response.range_high);
    if (response.alt_valid) printf(" (or 0x%08X)", (unsigned)response.rdata_alt);
    for (index = 0; index < response.accepts; index++)
      printf(" (or 0x%08X)", (unsigned)response.accept[index]);
    printf("\n");
  }
  return result;
}

int gmb_vec_m_irq(long long cycle) {
  int word;
  int sure = 0;
  int maybe = 0;
  advance(0, cycle);
  advance(1, cycle);
  for (word = 0; word < 2; word++) {
    uint32_t bits_sure;
    uint32_t bits_maybe;
    status_range(word, cycle, &bits_sure, &bits_maybe);
    if (bits_sure & (uint32_t)irq_enable[word]) sure = 1;
    if (bits_maybe & (uint32_t)irq_enable[word]) maybe = 1;
  }
  return sure ? 1 : (maybe ? 2 : 0);
}

/* Model state */
int gmb_vec_m_coef(int dir, int tone, int row_line, int column_line) {
  const cell_t *cell = &coef_cells[dir & 1][(tone & 0xFFF) * GMB_VEC_LINES + (row_line & 3)];
  int term;
  if ((row_line & 3) == (column_line & 3)) return 0x4000;
  if (!cell->count) return 0;
  term = vec_line_term(row_line & 3, column_line & 3);
  return (cell_newest(cell)[2 * term] & 0xFFFF) | (cell_newest(cell)[2 * term + 1] << 16);
}

int gmb_vec_m_diag(int line, int tone, int *d_re, int *d_im, int *r_re, int *r_im, int *r_exp) {
  const cell_t *cell = &diag_cells[(tone & 0xFFF) * GMB_VEC_LINES + (line & 3)];
  *d_re = cell->count ? cell_newest(cell)[0] : 0;
  *d_im = cell->count ? cell_newest(cell)[1] : 0;
  return gmb_vec_recip(*d_re, *d_im, r_re, r_im, r_exp);
}

void gmb_vec_m_sync_ref(int dir, int *index, int *phase, int *count) {
  *index = dirs[dir & 1].ref_index;
  *phase = dirs[dir & 1].ref_phase;
  *count = dirs[dir & 1].ref_count;
}

int gmb_vec_m_counter(int addr) {
  int address = addr & 0xFFFF;
  if (address >= 0x14 && address <= 0x2C) return globals[(address - 0x14) / 4].total;
  if (address >= 0x400 && address < 0xC00) {
    direction_t *d = &dirs[address >= 0x800];
    int offset = address & 0x3FF;
    if (offset >= 0x060 && offset < 0x0B0)
      return d->counters[(offset - 0x060) / 0x10][(offset >> 2) & 3].total;
    if (offset == 0x0B0) return d->flush_drop.total;
  }
  return -1;
}

int gmb_vec_m_pending(int dir) {
  int row;
  int pending = 0;
  for (row = 0; row < VEC_ROWS; row++) {
    const cell_t *cell = &coef_cells[dir & 1][row];
    int version;
    for (version = 1; version < cell->count; version++)
      if (version_high(cell, version) == NEVER) {
        pending++;
        break;
      }
  }
  return pending;
}

int gmb_vec_m_sync_sets(int dir, int *last_count, int *last_complete) {
  *last_count = dirs[dir & 1].last_sync_count;
  *last_complete = dirs[dir & 1].last_sync_complete;
  return dirs[dir & 1].sync_sets;
}

int gmb_vec_m_updates(void) { return updates_done; }

int gmb_vec_m_checks(void) { return model_checks; }
