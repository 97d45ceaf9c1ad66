#include "pd_trigger_model.h"

#include <stdlib.h>
#include <string.h>

#define WINDOW_WORDS 1024
#define HISTORY      7
#define SLOT_WHERE   0x80

enum {
  COND_COMPARATOR = 1u << 0,
  COND_VIOLATION = 1u << 1,
  COND_CROSS = 1u << 4,
  COND_COUNTER = 1u << 7,
  COND_EXTERNAL = 1u << 10
};

typedef struct {
  int subch;
  uint32_t raw[3];
  uint64_t itime;
  uint64_t ts;
  uint64_t violations;
  uint32_t hits;
  unsigned cross;
} step_record_t;

struct pd_trig {
  int num_states;
  int num_comparators;
  uint32_t reg[WINDOW_WORDS];

  /* sequencer */
  int armed;
  int ignored;
  int state;
  uint32_t occurrences[2];
  uint32_t steps_in_state;
  uint32_t counter[PD_TRIG_COUNTERS];
  unsigned running;
  uint32_t history[HISTORY][PD_TRIG_COUNTERS];
  uint64_t fires;
  uint64_t records_lost;

  /* the step being taken */
  uint64_t step;
  int trig_in;
  uint64_t slot_itime;
  uint64_t slot_ts;
  int count;
  step_record_t record[PD_TRIG_MAX_RECORDS];

  /* results of the step */
  int fired;
  int taken;
  int have_out;
  int out_fires;
  int writers;
  pd_trig_record_t out;
  uint64_t last_key;
};

pd_trig_t *pd_trig_create(int num_states, int num_comparators)
{
  pd_trig_t *trig;
  if (num_states < 1 || num_states > PD_TRIG_MAX_STATES || num_comparators < 1 ||
      num_comparators > PD_TRIG_MAX_COMPARATORS) {
    return NULL;
  }
  trig = calloc(1, sizeof(*trig));
  if (trig) {
    trig->num_states = num_states;
    trig->num_comparators = num_comparators;
  }
  return trig;
}

void pd_trig_destroy(pd_trig_t *trig)
{
  free(trig);
}

void pd_trig_reset(pd_trig_t *trig)
{
  int states = trig->num_states;
  int comparators = trig->num_comparators;
  memset(trig, 0, sizeof(*trig));
  trig->num_states = states;
  trig->num_comparators = comparators;
}

/* register map */

static uint32_t reg(const pd_trig_t *trig, uint32_t offset)
{
  return trig->reg[(offset & 0xFFF) / 4];
}

/* mask of the writable bits at an offset, 0 for a read-only register, -1 when none exists */
static int64_t writable(const pd_trig_t *trig, uint32_t offset)
{
  if (offset & 3 || offset >= 0x1000) {
    return -1;
  }
  if (offset == PD_TRIG_SEQ_CTRL) {
    return 1;
  }
  if (offset == PD_TRIG_SEQ_STATUS || offset == PD_TRIG_SEQ_FIRES || offset == PD_TRIG_SEQ_RECORDS_LOST) {
    return 0;
  }
  if (offset >= PD_TRIG_VIOL_SEL0 && offset < PD_TRIG_CROSS0) {
    return ((offset - PD_TRIG_VIOL_SEL0) / 4) % 2 ? 0x7FF : 0xFFFFFFFFu;
  }
  if (offset >= PD_TRIG_CROSS0 && offset < PD_TRIG_COUNTER_CFG0) {
    return 0x1F1F;
  }
  if (offset >= PD_TRIG_COUNTER_CFG0 && offset < PD_TRIG_COUNTER_THRESHOLD) {
    return 0x11F;
  }
  if (offset >= PD_TRIG_COUNTER_THRESHOLD && offset < PD_TRIG_COUNTER0) {
    return 0xFFFFFFFFu;
  }
  if (offset >= PD_TRIG_COUNTER0 && offset < PD_TRIG_COUNTER0 + 16) {
    return 0;
  }
  if (offset >= PD_TRIG_COMPARATOR0 && offset < PD_TRIG_STATE0) {
    uint32_t index = (offset - PD_TRIG_COMPARATOR0) / 32;
    uint32_t word = (offset - PD_TRIG_COMPARATOR0) % 32 / 4;
    if ((int)index >= trig->num_comparators) {
      return -1;
    }
    if (word == 7) {
      return 0;
    }
    return word == 6 ? 0xF : 0xFFFFFFFFu;
  }
  if (offset >= PD_TRIG_STATE0) {
    uint32_t index = (offset - PD_TRIG_STATE0) / 64;
    uint32_t word = (offset - PD_TRIG_STATE0) % 64 / 4;
    uint32_t selects = trig->num_comparators >= 32 ? 0xFFFFFFFFu : (1u << trig->num_comparators) - 1;
    if ((int)index >= trig->num_states) {
      return -1;
    }
    switch (word) {
    case 0:
    case 4:
      return selects;
    case 1:
    case 5:
      return 0x7FF;
    case 2:
    case 6:
      return 0xFFFF;
    case 3:
    case 7:
    case 9:
      return 0xFFF3F;
    case 8:
      return 0xFFFFFF;
    default:
      return 0;
    }
  }
  return -1;
}

static void arm(pd_trig_t *trig)
{
  trig->armed = 1;
  trig->ignored = 0;
  trig->state = 0;
  trig->occurrences[0] = 0;
  trig->occurrences[1] = 0;
  trig->steps_in_state = 0;
  trig->running = 0;
  memset(trig->counter, 0, sizeof(trig->counter));
  memset(trig->history, 0, sizeof(trig->history));
}

int pd_trig_write(pd_trig_t *trig, uint32_t offset, uint32_t value)
{
  int64_t mask = writable(trig, offset);
  if (mask < 0) {
    return 0;
  }
  if (offset == PD_TRIG_SEQ_CTRL) {
    if ((value & 1) && !trig->armed) {
      arm(trig);
    } else if (!(value & 1)) {
      trig->armed = 0;
    }
    trig->reg[0] = value & 1;
    return 1;
  }
  if (offset == PD_TRIG_SEQ_FIRES) {
    trig->fires = 0;
    return 1;
  }
  if (offset == PD_TRIG_SEQ_RECORDS_LOST) {
    trig->records_lost = 0;
    return 1;
  }
  if (mask == 0) {
    return 1;
  }
  if (trig->armed) {
    trig->ignored = 1;
    return 1;
  }
  trig->reg[offset / 4] = value & (uint32_t)mask;
  return 1;
}

static uint32_t saturate(uint64_t value)
{
  return value > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)value;
}

int pd_trig_read(const pd_trig_t *trig, uint32_t offset, uint32_t *value)
{
  int64_t mask = writable(trig, offset);
  if (mask < 0) {
    *value = 0;
    return 0;
  }
  switch (offset) {
  case PD_TRIG_SEQ_STATUS:
    *value = (uint32_t)trig->state | ((uint32_t)trig->armed << 4) | ((uint32_t)trig->ignored << 5);
    return 1;
  case PD_TRIG_SEQ_FIRES:
    *value = saturate(trig->fires);
    return 1;
  case PD_TRIG_SEQ_RECORDS_LOST:
    *value = saturate(trig->records_lost);
    return 1;
  default:
    break;
  }
  if (offset >= PD_TRIG_COUNTER0 && offset < PD_TRIG_COUNTER0 + 16) {
    *value = trig->counter[(offset - PD_TRIG_COUNTER0) / 4];
    return 1;
  }
  *value = reg(trig, offset);
  return 1;
}

/* steps */

void pd_trig_step_begin(pd_trig_t *trig, uint64_t step, int trig_in, uint64_t slot_itime, uint64_t slot_ts)
{
  trig->step = step;
  trig->trig_in = trig_in != 0;
  trig->slot_itime = slot_itime;
  trig->slot_ts = slot_ts;
  trig->count = 0;
  trig->fired = 0;
  trig->taken = 0;
  trig->have_out = 0;
  trig->out_fires = 0;
  trig->writers = 0;
}

/* the raw command record as a comparator sees it */
void pd_trig_command(pd_trig_t *trig, int subch, int cmd, int ap, int rank, int bg, int bank, uint32_t addr,
                     uint64_t itime, uint64_t ts, uint64_t violations)
{
  step_record_t *record;
  uint64_t low = 0;
  uint64_t high = 0;
  uint32_t row = 0;
  uint32_t col = 0;
  if (trig->count >= PD_TRIG_MAX_RECORDS) {
    return;
  }
  record = &trig->record[trig->count++];
  if (cmd == 2 || cmd == 3) {
    col = addr & 0x7FF;
  } else {
    row = addr & 0x3FFFF;
  }
  low = (uint64_t)(cmd & 0x1F) | ((uint64_t)(ap & 1) << 5) | ((uint64_t)(subch & 7) << 6) |
        ((uint64_t)(rank & 0xF) << 9) | ((uint64_t)(bg & 7) << 13) | ((uint64_t)(bank & 3) << 16) |
        ((uint64_t)row << 18) | ((uint64_t)col << 36) | ((ts & 0x1FFFF) << 47);
  high = (ts & 0xFFFFFFFFFFFFull) >> 17;
  record->raw[0] = (uint32_t)low;
  record->raw[1] = (uint32_t)(low >> 32);
  record->raw[2] = (uint32_t)high;
  record->subch = subch;
  record->itime = itime;
  record->ts = ts;
  record->violations = violations;
}

static int comparator_hits(const pd_trig_t *trig, int index, const step_record_t *record)
{
  uint32_t base = PD_TRIG_COMPARATOR0 + 32u * (uint32_t)index;
  uint32_t subch = reg(trig, base + 0x18);
  for (int word = 0; word < 3; word++) {
    uint32_t mask = reg(trig, base + 4u * (uint32_t)word);
    uint32_t match = reg(trig, base + 12 + 4u * (uint32_t)word);
    if ((record->raw[word] & mask) != (match & mask)) {
      return 0;
    }
  }
  return (subch & 8) || (int)(subch & 7) == record->subch;
}

static int record_before(const step_record_t *a, const step_record_t *b)
{
  return a->itime < b->itime || (a->itime == b->itime && a->subch < b->subch);
}

static void order_records(pd_trig_t *trig)
{
  for (int i = 1; i < trig->count; i++) {
    step_record_t moving = trig->record[i];
    int j = i;
    while (j > 0 && record_before(&moving, &trig->record[j - 1])) {
      trig->record[j] = trig->record[j - 1];
      j--;
    }
    trig->record[j] = moving;
  }
}

static void prepare_records(pd_trig_t *trig)
{
  order_records(trig);
  for (int i = 0; i < trig->count; i++) {
    step_record_t *record = &trig->record[i];
    record->hits = 0;
    for (int c = 0; c < trig->num_comparators; c++) {
      if (comparator_hits(trig, c, record)) {
        record->hits |= 1u << c;
      }
    }
  }
  for (int i = 0; i < trig->count; i++) {
    step_record_t *record = &trig->record[i];
    record->cross = 0;
    for (int term = 0; term < 4; term++) {
      uint32_t cross = reg(trig, PD_TRIG_CROSS0 + 4u * (uint32_t)term);
      int a = (int)(cross & 0x1F);
      int b = (int)((cross >> 8) & 0x1F);
      if (a >= trig->num_comparators || !(record->hits >> a & 1)) {
        continue;
      }
      for (int j = 0; j < trig->count; j++) {
        const step_record_t *other = &trig->record[j];
        if (other->subch != record->subch && other->itime / 8 == record->itime / 8 && b < trig->num_comparators &&
            (other->hits >> b & 1)) {
          record->cross |= 1u << term;
          break;
        }
      }
    }
  }
}

static uint32_t branch_reg(const pd_trig_t *trig, int branch, uint32_t word)
{
  return reg(trig, PD_TRIG_STATE0 + 64u * (uint32_t)trig->state + 16u * (uint32_t)branch + word);
}

static int record_condition(uint32_t cond)
{
  return (cond & (COND_COMPARATOR | COND_VIOLATION | COND_CROSS)) != 0;
}

static int clock_condition(uint32_t cond)
{
  return !record_condition(cond) && (cond & (COND_COUNTER | COND_EXTERNAL)) != 0;
}

/* the factors of a condition other than the record factors */
static int common_factors(const pd_trig_t *trig, uint32_t cond)
{
  if (cond & COND_COUNTER) {
    int k = (int)((cond >> 8) & 3);
    uint32_t threshold = reg(trig, PD_TRIG_COUNTER_THRESHOLD + 4u * (uint32_t)k);
    if (trig->history[HISTORY - 1][k] < threshold) {
      return 0;
    }
  }
  if ((cond & COND_EXTERNAL) && !trig->trig_in) {
    return 0;
  }
  return 1;
}

static int holds_on_record(const pd_trig_t *trig, int branch, const step_record_t *record)
{
  uint32_t cond = branch_reg(trig, branch, 4);
  if (!record_condition(cond)) {
    return 0;
  }
  if ((cond & COND_COMPARATOR) && !(record->hits & branch_reg(trig, branch, 0))) {
    return 0;
  }
  if (cond & COND_VIOLATION) {
    int v = (int)((cond >> 2) & 3);
    uint64_t select = reg(trig, PD_TRIG_VIOL_SEL0 + 8u * (uint32_t)v) |
                      ((uint64_t)reg(trig, PD_TRIG_VIOL_SEL0 + 8u * (uint32_t)v + 4) << 32);
    if (!(record->violations & select)) {
      return 0;
    }
  }
  if ((cond & COND_CROSS) && !(record->cross >> ((cond >> 5) & 3) & 1)) {
    return 0;
  }
  return common_factors(trig, cond);
}

static int holds_on_slot(const pd_trig_t *trig, int branch)
{
  uint32_t cond = branch_reg(trig, branch, 4);
  return clock_condition(cond) && common_factors(trig, cond);
}

static void take(pd_trig_t *trig, int branch, uint32_t action, uint64_t itime, uint64_t ts, int where)
{
  int target = (int)(action & 0xF);
  int entered = target >= trig->num_states ? 0 : target;
  int fire = (action >> 4) & 1;
  int record = (action >> 5) & 1;
  unsigned start = (action >> 8) & 0xF;
  unsigned stop = (action >> 12) & 0xF;
  unsigned clear = (action >> 16) & 0xF;

  trig->running = (trig->running | start) & ~stop;
  for (int k = 0; k < PD_TRIG_COUNTERS; k++) {
    if (clear >> k & 1) {
      trig->counter[k] = 0;
    }
  }
  if (fire) {
    trig->fires++;
    trig->fired = 1;
  }
  if (fire || record) {
    trig->writers++;
    if (!trig->have_out || (fire && !trig->out_fires)) {
      trig->have_out = 1;
      trig->out_fires = fire;
      trig->out.source = fire ? 1 : 2;
      trig->out.state = trig->state;
      trig->out.branch = branch;
      trig->out.target = entered;
      trig->out.where = where;
      trig->out.itime = itime;
      trig->out.ts = ts;
      trig->out.step = trig->step;
    }
  }
  trig->state = entered;
  trig->occurrences[0] = 0;
  trig->occurrences[1] = 0;
  trig->steps_in_state = 0;
  trig->taken = 1;
}

/* counts the branches on which the condition holds; returns the branch reached, or -1 */
static int reach(pd_trig_t *trig, const int holds[2])
{
  int reached = -1;
  for (int b = 1; b >= 0; b--) {
    if (holds[b]) {
      uint32_t need = branch_reg(trig, b, 8) & 0xFFFF;
      trig->occurrences[b]++;
      if (trig->occurrences[b] >= (need ? need : 1)) {
        reached = b;
      }
    }
  }
  return reached;
}

void pd_trig_step_end(pd_trig_t *trig)
{
  if (trig->armed) {
    prepare_records(trig);

    for (int i = 0; i < trig->count; i++) {
      const step_record_t *record = &trig->record[i];
      int holds[2];
      int branch;
      for (int k = 0; k < PD_TRIG_COUNTERS; k++) {
        uint32_t cfg = reg(trig, PD_TRIG_COUNTER_CFG0 + 4u * (uint32_t)k);
        int comparator = (int)(cfg & 0x1F);
        if ((trig->running >> k & 1) && !(cfg & 0x100) && comparator < trig->num_comparators &&
            (record->hits >> comparator & 1) && trig->counter[k] != 0xFFFFFFFFu) {
          trig->counter[k]++;
        }
      }
      holds[0] = holds_on_record(trig, 0, record);
      holds[1] = holds_on_record(trig, 1, record);
      branch = reach(trig, holds);
      if (branch >= 0) {
        take(trig, branch, branch_reg(trig, branch, 12), record->itime, record->ts, record->subch);
      }
    }

    /* clock slot, then the timeout */
    {
      int holds[2];
      int branch;
      holds[0] = holds_on_slot(trig, 0);
      holds[1] = holds_on_slot(trig, 1);
      branch = reach(trig, holds);
      if (branch >= 0) {
        take(trig, branch, branch_reg(trig, branch, 12), trig->slot_itime, trig->slot_ts, SLOT_WHERE);
      } else if (!trig->taken) {
        uint32_t timeout = reg(trig, PD_TRIG_STATE0 + 64u * (uint32_t)trig->state + 0x20);
        trig->steps_in_state++;
        if (timeout != 0 && trig->steps_in_state == timeout) {
          take(trig, 2, reg(trig, PD_TRIG_STATE0 + 64u * (uint32_t)trig->state + 0x24), trig->slot_itime,
               trig->slot_ts, SLOT_WHERE);
        }
      }
    }

    for (int k = 0; k < PD_TRIG_COUNTERS; k++) {
      uint32_t cfg = reg(trig, PD_TRIG_COUNTER_CFG0 + 4u * (uint32_t)k);
      if ((trig->running >> k & 1) && (cfg & 0x100) && trig->counter[k] != 0xFFFFFFFFu) {
        trig->counter[k]++;
      }
    }
    if (trig->writers > 1) {
      trig->records_lost += (uint64_t)(trig->writers - 1);
    }
    if (trig->have_out) {
      trig->out.key = trig->out.itime > trig->last_key ? trig->out.itime : trig->last_key;
      trig->last_key = trig->out.key;
    }
  }

  /* the counter factor of step n sees the values after step n - 7 */
  memmove(trig->history[1], trig->history[0], sizeof(trig->history[0]) * (HISTORY - 1));
  memcpy(trig->history[0], trig->counter, sizeof(trig->counter));
}

int pd_trig_fired(const pd_trig_t *trig)
{
  return trig->fired;
}

int pd_trig_record_out(const pd_trig_t *trig, pd_trig_record_t *record)
{
  if (trig->have_out && record) {
    *record = trig->out;
  }
  return trig->have_out;
}

int pd_trig_state(const pd_trig_t *trig)
{
  return trig->state;
}

int pd_trig_armed(const pd_trig_t *trig)
{
  return trig->armed;
}

uint32_t pd_trig_counter(const pd_trig_t *trig, int index)
{
  return (index >= 0 && index < PD_TRIG_COUNTERS) ? trig->counter[index] : 0;
}

uint64_t pd_trig_fires(const pd_trig_t *trig)
{
  return trig->fires;
}

uint64_t pd_trig_records_lost(const pd_trig_t *trig)
{
  return trig->records_lost;
}

int pd_trig_taken(const pd_trig_t *trig)
{
  return trig->taken;
}

/* DPI */

void *pd_dpi_trig_new(int num_states, int num_comparators)
{
  return pd_trig_create(num_states, num_comparators);
}

void pd_dpi_trig_reset(void *trig)
{
  pd_trig_reset(trig);
}

int pd_dpi_trig_write(void *trig, int offset, int value)
{
  return pd_trig_write(trig, (uint32_t)offset, (uint32_t)value);
}

int pd_dpi_trig_read(void *trig, int offset)
{
  uint32_t value;
  pd_trig_read(trig, (uint32_t)offset, &value);
  return (int)value;
}

void pd_dpi_trig_step_begin(void *trig, uint64_t step, int trig_in, uint64_t slot_itime, uint64_t slot_ts)
{
  pd_trig_step_begin(trig, step, trig_in, slot_itime, slot_ts);
}

void pd_dpi_trig_command(void *trig, int subch, int cmd, int ap, int rank, int bg, int bank, int addr,
                         uint64_t itime, uint64_t ts, uint64_t violations)
{
  pd_trig_command(trig, subch, cmd, ap, rank, bg, bank, (uint32_t)addr, itime, ts, violations);
}

void pd_dpi_trig_step_end(void *trig)
{
  pd_trig_step_end(trig);
}

int pd_dpi_trig_fired(void *trig)
{
  return pd_trig_fired(trig);
}

int pd_dpi_trig_record(void *trig, int *source, int *state, int *branch, int *target, int *where, uint64_t *ts)
{
  pd_trig_record_t record;
  if (!pd_trig_record_out(trig, &record)) {
    return 0;
  }
  *source = record.source;
  *state = record.state;
  *branch = record.branch;
  *target = record.target;
  *where = record.where;
  *ts = record.ts;
  return 1;
}

uint64_t pd_dpi_trig_record_key(void *trig)
{
  pd_trig_record_t record;
  if (!pd_trig_record_out(trig, &record)) {
    return 0;
  }
  return record.key;
}

int pd_dpi_trig_state(void *trig)
{
  return pd_trig_state(trig);
}

int pd_dpi_trig_taken(void *trig)
{
  return pd_trig_taken(trig);
}
