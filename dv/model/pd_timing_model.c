#include "pd_timing_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_MODELS 8
#define MAX_PENDING 64
#define MAX_EVENTS 1024
#define MAX_PAIRS 8192
#define MAX_TIES 16
#define NO_TIME UINT64_MAX

enum { ST_NONE = 0, ST_SKIP = 1, ST_PASS = 2, ST_FAIL = 3 };
enum { POWER_ACTIVE = 0, POWER_DOWN = 1, POWER_SELF_REFRESH = 2 };
enum { AGG_NONE = 0, AGG_UNKNOWN = 1, AGG_KNOWN = 2 };

typedef struct {
  int known;
  uint64_t t;
  int cmd;
  int ap;
} ref_t;

typedef struct {
  int open_known;
  int open;
  uint32_t row;
  ref_t act;
  ref_t rd_open;
  ref_t wr_open;
  ref_t closer;
  int64_t raa;
} bank_t;

typedef struct {
  ref_t act;
  ref_t rd;
  ref_t wr;
} group_t;

typedef struct {
  int64_t unknown_since;
  int power_known;
  int power;
  ref_t power_entry;
  ref_t sre, srx, pde, pdx, mrw, mrr, refab, rfmab, pre;
  ref_t refsb[PDTM_MAX_BANKS];
  ref_t rfmsb[PDTM_MAX_BANKS];
  ref_t act_hist[4];
  int act_count;
  int started;
  uint64_t next_rise;
  int64_t low;
  int skip;
  int64_t high;
  int held;
  ref_t last_refresh;
  int set_known;
  unsigned set_mask;
  ref_t set_ref[PDTM_MAX_BANKS];
  group_t group[PDTM_MAX_GROUPS];
  bank_t bank[PDTM_MAX_GROUPS][PDTM_MAX_BANKS];
} rank_t;

typedef struct {
  int ranks;
  uint64_t first;
  uint64_t last;
  int merged;
} drop_t;

typedef struct {
  uint64_t itime;
  uint64_t offset;
} load_t;

typedef struct {
  rank_t rank[PDTM_MAX_RANKS];
  drop_t pending[MAX_PENDING];
  int pending_count;
  uint64_t span_last[PDTM_MAX_RANKS];
  int span_active[PDTM_MAX_RANKS];
  int paused;
  int64_t last_seen;
  int64_t last_lane;
} subch_t;

typedef struct {
  int subch, lane, rule;
  uint64_t others;
  int rank, group, bank, first_cmd, second_cmd;
  uint64_t first_itime, second_itime, first_ts, second_ts;
  int straddle;
  uint32_t measured, programmed;
} event_t;

typedef struct {
  int rule, subch, rank, group, bank;
  int64_t margin;
  uint64_t itime, ts;
  int order;
} pair_t;

typedef struct {
  int valid;
  int64_t margin;
  int subch, rank, group, bank;
  uint64_t ts;
} min_t;

typedef struct {
  int state;
  ref_t ref;
  int64_t measured;
  int64_t programmed;
  int group, bank;
} result_t;

typedef struct {
  int have_known;
  ref_t best;
  int group, bank;
  int have_unknown;
  int64_t unknown_bound;
} agg_t;

typedef struct {
  int used;
  int num_subch, num_ranks, num_groups, num_banks, ts_width;
  uint64_t ts_mask;
  int64_t reg[PDTM_NUM_REGS];
  uint64_t rule_enable, margin_mask;
  int enable;
  subch_t subch[PDTM_MAX_SUBCH];
  /* every load since the reset, oldest first, with the offset that it sets */
  load_t *loads;
  size_t load_count;
  size_t load_capacity;

  event_t events[MAX_EVENTS];
  int event_count;
  pair_t pairs[MAX_PAIRS];
  int pair_count;
  int viol_inc[PDTM_NUM_RULES];
  int skipped_inc;
  long long viol_total[PDTM_NUM_RULES];
  long long checked_total[PDTM_NUM_RULES];
  long long skipped_total;
  long long errors;

  min_t min[PDTM_NUM_RULES];
  int sample_valid;
  pair_t sample;
  uint64_t tie_ts[MAX_TIES];
  int tie_count;
  result_t last[PDTM_NUM_RULES];
} model_t;

static model_t *models[MAX_MODELS];

static model_t *get(int handle)
{
  if (handle < 0 || handle >= MAX_MODELS || models[handle] == NULL) {
    fprintf(stderr, "pd_timing_model: bad handle %d\n", handle);
    return NULL;
  }
  return models[handle];
}

static void error(model_t *m, const char *what)
{
  m->errors++;
  if (m->errors <= 20) {
    fprintf(stderr, "pd_timing_model: %s\n", what);
  }
}

static int rule_on(const model_t *m, int rule)
{
  return (int)((m->rule_enable >> rule) & 1u);
}

static ref_t make_ref(uint64_t t, int cmd, int ap)
{
  ref_t r;
  r.known = 1;
  r.t = t;
  r.cmd = cmd;
  r.ap = ap;
  return r;
}

static int64_t sat_margin(int64_t value)
{
  if (value > PDTM_MARGIN_MAX) {
    return PDTM_MARGIN_MAX;
  }
  if (value < PDTM_MARGIN_MIN) {
    return PDTM_MARGIN_MIN;
  }
  return value;
}

static uint32_t sat_spacing(int64_t value)
{
  if (value < 0) {
    return 0;
  }
  if (value > PDTM_SPACING_MAX) {
    return (uint32_t)PDTM_SPACING_MAX;
  }
  return (uint32_t)value;
}

static int is_pre(int cmd)
{
  return cmd == PDTM_CMD_PREAB || cmd == PDTM_CMD_PRESB || cmd == PDTM_CMD_PREPB;
}

static int is_known_cmd(int cmd)
{
  return cmd >= PDTM_CMD_ACT && cmd <= PDTM_CMD_PDX;
}

/* unknown state */

static void rank_unknown(const model_t *m, rank_t *rk, int64_t bound)
{
  int64_t since = rk->unknown_since;
  memset(rk, 0, sizeof(*rk));
  rk->unknown_since = bound > since ? bound : since;
  rk->next_rise = NO_TIME;
  rk->low = -m->reg[PDTM_T_REF_PULLIN];
  rk->high = m->reg[PDTM_T_REF_POSTPONE];
  rk->held = 1;
}

static void model_init_state(model_t *m)
{
  int s, r;
  for (s = 0; s < PDTM_MAX_SUBCH; s++) {
    subch_t *sc = &m->subch[s];
    memset(sc, 0, sizeof(*sc));
    sc->last_seen = -1;
    sc->last_lane = -1;
    sc->paused = 1;
    for (r = 0; r < PDTM_MAX_RANKS; r++) {
      sc->rank[r].unknown_since = -1;
      rank_unknown(m, &sc->rank[r], -1);
    }
  }
  m->load_count = 0;
  for (r = 0; r < PDTM_NUM_RULES; r++) {
    m->min[r].valid = 0;
  }
}

/* aggregation of references over several fields */

static void agg_init(agg_t *a)
{
  memset(a, 0, sizeof(*a));
  a->unknown_bound = INT64_MIN;
}

static void agg_add(agg_t *a, const ref_t *r, int64_t bound, int group, int bank)
{
  if (r->known) {
    if (!a->have_known || r->t > a->best.t) {
      a->have_known = 1;
      a->best = *r;
      a->group = group;
      a->bank = bank;
    }
  } else {
    a->have_unknown = 1;
    if (bound > a->unknown_bound) {
      a->unknown_bound = bound;
    }
  }
}

static void agg_add_unknown(agg_t *a, int64_t bound)
{
  a->have_unknown = 1;
  if (bound > a->unknown_bound) {
    a->unknown_bound = bound;
  }
}

static int agg_status(const agg_t *a)
{
  if (a->have_known && (!a->have_unknown || a->unknown_bound < (int64_t)a->best.t)) {
    return AGG_KNOWN;
  }
  if (a->have_known || a->have_unknown) {
    return AGG_UNKNOWN;
  }
  return AGG_NONE;
}

/* one rule check */

static void set_skip(const model_t *m, result_t *res, int rule)
{
  if (rule_on(m, rule)) {
    res[rule].state = ST_SKIP;
  }
}

static void set_timing(const model_t *m, result_t *res, int rule, const ref_t *ref, uint64_t now,
                       int64_t programmed, int group, int bank)
{
  result_t *r = &res[rule];
  if (!rule_on(m, rule)) {
    return;
  }
  if (!ref->known) {
    r->state = ST_SKIP;
    return;
  }
  r->ref = *ref;
  r->measured = (int64_t)(now - ref->t);
  r->programmed = programmed;
  r->group = group;
  r->bank = bank;
  r->state = r->measured < programmed ? ST_FAIL : ST_PASS;
}

static void set_timing_agg(const model_t *m, result_t *res, int rule, const agg_t *a, uint64_t now,
                           int64_t programmed, int group, int bank, int own_location)
{
  int status = agg_status(a);
  if (!rule_on(m, rule) || status == AGG_NONE) {
    return;
  }
  if (status == AGG_UNKNOWN) {
    res[rule].state = ST_SKIP;
    return;
  }
  if (own_location) {
    set_timing(m, res, rule, &a->best, now, programmed, group, bank);
  } else {
    set_timing(m, res, rule, &a->best, now, programmed, a->group, a->bank);
  }
}

static void set_legal(const model_t *m, result_t *res, int rule, int broken, const ref_t *ref,
                      uint64_t now, int group, int bank)
{
  result_t *r = &res[rule];
  if (!rule_on(m, rule)) {
    return;
  }
  if (!broken) {
    r->state = ST_PASS;
    return;
  }
  if (ref == NULL || !ref->known) {
    r->state = ST_SKIP;
    return;
  }
  r->ref = *ref;
  r->measured = (int64_t)(now - ref->t);
  r->programmed = 0;
  r->group = group;
  r->bank = bank;
  r->state = ST_FAIL;
}

/* banks covered by a command */

static int covered(const model_t *m, int cmd, int own_group, int own_bank, int group, int bank)
{
  (void)m;
  switch (cmd) {
    case PDTM_CMD_PREAB:
    case PDTM_CMD_REFAB:
    case PDTM_CMD_RFMAB:
    case PDTM_CMD_SRE:
      return 1;
    case PDTM_CMD_PRESB:
    case PDTM_CMD_REFSB:
    case PDTM_CMD_RFMSB:
      return bank == own_bank;
    case PDTM_CMD_PREPB:
      return group == own_group && bank == own_bank;
    default:
      return 0;
  }
}

/* margins and events */

static void add_pair(model_t *m, int rule, int subch, int rank, int group, int bank, int64_t margin,
                     uint64_t itime, uint64_t ts)
{
  pair_t *p;
  if (m->pair_count >= MAX_PAIRS) {
    error(m, "too many checked pairs in one clock");
    return;
  }
  p = &m->pairs[m->pair_count];
  p->rule = rule;
  p->subch = subch;
  p->rank = rank;
  p->group = group;
  p->bank = bank;
  p->margin = sat_margin(margin);
  p->itime = itime;
  p->ts = ts;
  p->order = m->pair_count;
  m->pair_count++;
}

static event_t *new_event(model_t *m)
{
  if (m->event_count >= MAX_EVENTS) {
    error(m, "too many events in one clock");
    return NULL;
  }
  memset(&m->events[m->event_count], 0, sizeof(event_t));
  return &m->events[m->event_count++];
}

/* the number of loads at or before t, so the newest of them is loads[n - 1] */
static size_t loads_up_to(const model_t *m, uint64_t t)
{
  size_t low = 0;
  size_t high = m->load_count;
  while (low < high) {
    size_t mid = low + (high - low) / 2;
    if (m->loads[mid].itime <= t) {
      low = mid + 1;
    } else {
      high = mid;
    }
  }
  return low;
}

/* a load took effect after first and at or before second */
static int straddles(const model_t *m, uint64_t first, uint64_t second)
{
  size_t n = loads_up_to(m, second);
  return n > 0 && m->loads[n - 1].itime > first;
}

/* A loaded time takes effect at phase 0 of its clock, so the offset at t is
   that of the newest load at or before t, and zero before the first. */
static uint64_t offset_at(const model_t *m, uint64_t t)
{
  size_t n = loads_up_to(m, t);
  return n > 0 ? m->loads[n - 1].offset : 0;
}

static void fill_times(const model_t *m, event_t *e, uint64_t first, uint64_t second,
                       uint64_t second_ts)
{
  e->first_itime = first;
  e->second_itime = second;
  e->second_ts = second_ts & m->ts_mask;
  e->first_ts = (second_ts - (second - first)) & m->ts_mask;
  e->straddle = straddles(m, first, second);
}

/* refresh debt, a low and a high bound */

/* a tREFI below 128 other than zero is taken as 128 */
static int64_t refresh_interval(const model_t *m)
{
  int64_t refi = m->reg[PDTM_T_REFI];
  return refi > 0 && refi < 128 ? 128 : refi;
}

static int64_t high_after_refresh(const rank_t *rk)
{
  return rk->held ? rk->high : rk->high - 1;
}

static void refresh_done(model_t *m, rank_t *rk, const ref_t *ref)
{
  int64_t pullin = m->reg[PDTM_T_REF_PULLIN];
  if (!rk->started) {
    rk->started = 1;
    rk->next_rise = refresh_interval(m) > 0 ? ref->t + (uint64_t)refresh_interval(m) : NO_TIME;
    rk->low = -pullin;
    rk->skip = 0;
    rk->high = m->reg[PDTM_T_REF_POSTPONE];
    rk->held = 0;
  } else {
    rk->high = high_after_refresh(rk);
    rk->held = 0;
    rk->low--;
    if (rk->low < -pullin) {
      rk->low = -pullin;
      rk->skip = 1;
    }
  }
  rk->last_refresh = *ref;
}

static void debt_rise(model_t *m, int s, int r)
{
  subch_t *sc = &m->subch[s];
  rank_t *rk = &sc->rank[r];
  uint64_t t = rk->next_rise;
  int64_t limit = m->reg[PDTM_T_REF_POSTPONE];
  /* a time-driven report is stamped as a command at its CK would be */
  uint64_t ts = (t + offset_at(m, t)) & m->ts_mask;

  rk->next_rise = refresh_interval(m) > 0 ? t + (uint64_t)refresh_interval(m) : NO_TIME;

  /* high bound */
  if (rk->high >= limit) {
    rk->held = 1;
  } else if (!rk->held) {
    rk->high++;
  }

  /* low bound; a skipped rise is no rise of the debt and no checked pair */
  if (rk->skip) {
    rk->skip = 0;
    return;
  }
  rk->low++;
  if (!rule_on(m, PDTM_R_REF_POSTPONE)) {
    return;
  }
  m->checked_total[PDTM_R_REF_POSTPONE]++;
  add_pair(m, PDTM_R_REF_POSTPONE, s, r, 0, 0, limit - rk->low, t, ts);
  if (rk->low == limit + 1) {
    event_t *e = new_event(m);
    m->viol_inc[PDTM_R_REF_POSTPONE]++;
    m->viol_total[PDTM_R_REF_POSTPONE]++;
    if (e != NULL) {
      e->subch = s;
      e->lane = PDTM_NUM_LANES;
      e->rule = PDTM_R_REF_POSTPONE;
      e->others = 0;
      e->rank = r;
      e->group = 0;
      e->bank = 0;
      e->first_cmd = rk->last_refresh.cmd;
      e->second_cmd = PDTM_CMD_NONE;
      fill_times(m, e, rk->last_refresh.t, t, ts);
      e->measured = sat_spacing(rk->low);
      e->programmed = (uint32_t)limit;
    }
  }
}

/* drops and debt rises in time order, each strictly before its limit */
static void advance(model_t *m, int s, uint64_t rise_limit, uint64_t drop_limit)
{
  subch_t *sc = &m->subch[s];
  for (;;) {
    int r, i;
    int rise_rank = -1;
    uint64_t rise_t = NO_TIME;
    int drop_index = -1;
    uint64_t drop_t = NO_TIME;

    for (r = 0; r < m->num_ranks; r++) {
      rank_t *rk = &sc->rank[r];
      if (rk->started && rk->next_rise != NO_TIME && rk->next_rise < rise_limit &&
          rk->next_rise < rise_t) {
        rise_t = rk->next_rise;
        rise_rank = r;
      }
    }
    for (i = 0; i < sc->pending_count; i++) {
      if (sc->pending[i].first < drop_limit && sc->pending[i].first < drop_t) {
        drop_t = sc->pending[i].first;
        drop_index = i;
      }
    }
    if (drop_index >= 0 && (rise_rank < 0 || drop_t <= rise_t)) {
      drop_t = sc->pending[drop_index].last;
      for (r = 0; r < m->num_ranks; r++) {
        if ((sc->pending[drop_index].ranks >> r) & 1) {
          rank_unknown(m, &sc->rank[r], (int64_t)drop_t);
          if (sc->pending[drop_index].merged) {
            sc->span_active[r] = 1;
            sc->span_last[r] = drop_t;
          }
        }
      }
      sc->pending[drop_index] = sc->pending[sc->pending_count - 1];
      sc->pending_count--;
    } else if (rise_rank >= 0) {
      debt_rise(m, s, rise_rank);
    } else {
      break;
    }
  }
}

/* A reference 2^24 - 1 CK or more before the command is replaced by the time exactly that
   far back. Its command and location stay, and a count rule keeps its count. */
static void beyond_horizon(result_t *r, int rule, uint64_t now)
{
  if (!r->ref.known || rule == PDTM_R_REF_POSTPONE || rule == PDTM_R_REF_PULLIN ||
      now - r->ref.t < (uint64_t)PDTM_HORIZON) {
    return;
  }
  r->ref.t = now - (uint64_t)PDTM_HORIZON;
  if (rule != PDTM_R_RAA_MMT) {
    r->measured = PDTM_HORIZON;
  }
}

/* one command */

static void check_command(model_t *m, int s, int cmd, int rank, int group, int bank, uint64_t now,
                          result_t *res)
{
  subch_t *sc = &m->subch[s];
  rank_t *rk = &sc->rank[rank];
  bank_t *bk = &rk->bank[group][bank];
  group_t *gp = &rk->group[group];
  const int64_t *reg = m->reg;
  int g, b, q;
  agg_t a;

  /* power state legality */
  if (cmd != PDTM_CMD_SRX) {
    if (!rk->power_known) {
      set_skip(m, res, PDTM_R_ILL_SR);
    } else {
      set_legal(m, res, PDTM_R_ILL_SR, rk->power == POWER_SELF_REFRESH, &rk->power_entry, now,
                group, bank);
    }
  }
  if (cmd != PDTM_CMD_PDX) {
    if (!rk->power_known) {
      set_skip(m, res, PDTM_R_ILL_PD);
    } else {
      set_legal(m, res, PDTM_R_ILL_PD, rk->power == POWER_DOWN, &rk->power_entry, now, group,
                bank);
    }
  }
  if (cmd == PDTM_CMD_SRX || cmd == PDTM_CMD_PDX) {
    if (!rk->power_known) {
      set_skip(m, res, PDTM_R_ILL_EXIT);
    } else {
      int broken = cmd == PDTM_CMD_SRX ? rk->power != POWER_SELF_REFRESH : rk->power != POWER_DOWN;
      agg_init(&a);
      agg_add(&a, &rk->srx, rk->unknown_since, group, bank);
      agg_add(&a, &rk->pdx, rk->unknown_since, group, bank);
      if (agg_status(&a) == AGG_KNOWN) {
        set_legal(m, res, PDTM_R_ILL_EXIT, broken, &a.best, now, group, bank);
      } else {
        set_legal(m, res, PDTM_R_ILL_EXIT, broken, NULL, now, group, bank);
      }
    }
  }

  /* bank state legality */
  if (cmd == PDTM_CMD_ACT) {
    if (!bk->open_known) {
      set_skip(m, res, PDTM_R_ILL_ACT_OPEN);
    } else {
      set_legal(m, res, PDTM_R_ILL_ACT_OPEN, bk->open, &bk->act, now, group, bank);
    }
  }
  if (cmd == PDTM_CMD_RD || cmd == PDTM_CMD_WR) {
    if (!bk->open_known) {
      set_skip(m, res, PDTM_R_ILL_CAS_CLOSED);
    } else {
      set_legal(m, res, PDTM_R_ILL_CAS_CLOSED, !bk->open, &bk->closer, now, group, bank);
    }
  }
  if (cmd == PDTM_CMD_REFAB || cmd == PDTM_CMD_RFMAB || cmd == PDTM_CMD_SRE ||
      cmd == PDTM_CMD_REFSB || cmd == PDTM_CMD_RFMSB) {
    agg_init(&a);
    for (g = 0; g < m->num_groups; g++) {
      for (b = 0; b < m->num_banks; b++) {
        bank_t *cb = &rk->bank[g][b];
        if (!covered(m, cmd, group, bank, g, b)) {
          continue;
        }
        if (!cb->open_known) {
          agg_add_unknown(&a, INT64_MAX);
        } else if (cb->open) {
          agg_add(&a, &cb->act, rk->unknown_since, g, b);
        }
      }
    }
    switch (agg_status(&a)) {
      case AGG_KNOWN:
        set_legal(m, res, PDTM_R_ILL_REF_OPEN, 1, &a.best, now, a.group, a.bank);
        break;
      case AGG_UNKNOWN:
        set_skip(m, res, PDTM_R_ILL_REF_OPEN);
        break;
      default:
        set_legal(m, res, PDTM_R_ILL_REF_OPEN, 0, NULL, now, group, bank);
        break;
    }
  }
  if (cmd == PDTM_CMD_REFSB) {
    if (!rk->set_known) {
      set_skip(m, res, PDTM_R_ILL_REFSB_SET);
    } else {
      set_legal(m, res, PDTM_R_ILL_REFSB_SET, (int)((rk->set_mask >> bank) & 1u),
                &rk->set_ref[bank], now, group, bank);
    }
  }

  /* refresh pull-in, at a REFab or at the REFsb that completes a set */
  if (cmd == PDTM_CMD_REFAB || cmd == PDTM_CMD_REFSB) {
    int applies = 1;
    int unknown = !rk->started;
    if (cmd == PDTM_CMD_REFSB) {
      unsigned full = (1u << m->num_banks) - 1u;
      if (!rk->set_known) {
        unknown = 1;
      } else {
        applies = !((rk->set_mask >> bank) & 1u) && ((rk->set_mask | (1u << bank)) == full);
      }
    }
    if (applies && rule_on(m, PDTM_R_REF_PULLIN)) {
      if (unknown || !rk->last_refresh.known) {
        res[PDTM_R_REF_PULLIN].state = ST_SKIP;
      } else {
        result_t *r = &res[PDTM_R_REF_PULLIN];
        int64_t ahead = -high_after_refresh(rk);
        r->ref = rk->last_refresh;
        r->measured = ahead;
        r->programmed = reg[PDTM_T_REF_PULLIN];
        r->group = group;
        r->bank = bank;
        r->state = ahead > reg[PDTM_T_REF_PULLIN] ? ST_FAIL : ST_PASS;
      }
    }
  }

  /* rolling accumulated activations */
  if (cmd == PDTM_CMD_ACT && rule_on(m, PDTM_R_RAA_MMT)) {
    if (!bk->act.known) {
      res[PDTM_R_RAA_MMT].state = ST_SKIP;
    } else {
      result_t *r = &res[PDTM_R_RAA_MMT];
      r->ref = bk->act;
      r->measured = bk->raa + 1;
      r->programmed = reg[PDTM_T_RAAMMT];
      r->group = group;
      r->bank = bank;
      r->state = r->measured > r->programmed ? ST_FAIL : ST_PASS;
    }
  }

  /* refresh and RFM spacing */
  set_timing(m, res, PDTM_R_RFC, &rk->refab, now, reg[PDTM_T_RFC], group, bank);
  set_timing(m, res, PDTM_R_RFM, &rk->rfmab, now, reg[PDTM_T_RFM], group, bank);
  if (cmd == PDTM_CMD_ACT) {
    set_timing(m, res, PDTM_R_RFCSB, &rk->refsb[bank], now, reg[PDTM_T_RFCSB], group, bank);
    set_timing(m, res, PDTM_R_RFMSB, &rk->rfmsb[bank], now, reg[PDTM_T_RFMSB], group, bank);
  }
  if (cmd == PDTM_CMD_ACT || cmd == PDTM_CMD_REFSB) {
    agg_init(&a);
    for (b = 0; b < m->num_banks; b++) {
      if (cmd == PDTM_CMD_ACT && b == bank) {
        continue;
      }
      agg_add(&a, &rk->refsb[b], rk->unknown_since, group, bank);
    }
    set_timing_agg(m, res, PDTM_R_REFSBRD, &a, now, reg[PDTM_T_REFSBRD], group, bank, 1);
  }

  /* same bank */
  if (cmd == PDTM_CMD_ACT) {
    set_timing(m, res, PDTM_R_RC, &bk->act, now, reg[PDTM_T_RC], group, bank);
    /* RP and RP_AP are one check whose rule depends on the closing command, so an unknown
       closer skips one check */
    if (!bk->open_known || (!bk->open && !bk->closer.known)) {
      if (rule_on(m, PDTM_R_RP)) {
        set_skip(m, res, PDTM_R_RP);
      } else {
        set_skip(m, res, PDTM_R_RP_AP);
      }
    } else if (!bk->open) {
      if (bk->closer.ap) {
        int64_t sum = reg[PDTM_T_RP] +
                      (bk->closer.cmd == PDTM_CMD_RD ? reg[PDTM_T_RTP] : reg[PDTM_T_WRPRE]);
        set_timing(m, res, PDTM_R_RP_AP, &bk->closer, now, sum, group, bank);
      } else {
        set_timing(m, res, PDTM_R_RP, &bk->closer, now, reg[PDTM_T_RP], group, bank);
      }
    }
  }
  if (cmd == PDTM_CMD_RD || cmd == PDTM_CMD_WR) {
    set_timing(m, res, PDTM_R_RCD, &bk->act, now, reg[PDTM_T_RCD], group, bank);
  }
  if (is_pre(cmd)) {
    agg_t ras, rtp, wrpre;
    agg_init(&ras);
    agg_init(&rtp);
    agg_init(&wrpre);
    for (g = 0; g < m->num_groups; g++) {
      for (b = 0; b < m->num_banks; b++) {
        bank_t *cb = &rk->bank[g][b];
        if (!covered(m, cmd, group, bank, g, b)) {
          continue;
        }
        if (!cb->open_known) {
          agg_add_unknown(&ras, INT64_MAX);
          agg_add_unknown(&rtp, INT64_MAX);
          agg_add_unknown(&wrpre, INT64_MAX);
        } else if (cb->open) {
          agg_add(&ras, &cb->act, rk->unknown_since, g, b);
          if (cb->rd_open.known) {
            agg_add(&rtp, &cb->rd_open, rk->unknown_since, g, b);
          }
          if (cb->wr_open.known) {
            agg_add(&wrpre, &cb->wr_open, rk->unknown_since, g, b);
          }
        }
      }
    }
    set_timing_agg(m, res, PDTM_R_RAS, &ras, now, reg[PDTM_T_RAS], group, bank, 0);
    set_timing_agg(m, res, PDTM_R_RTP, &rtp, now, reg[PDTM_T_RTP], group, bank, 0);
    set_timing_agg(m, res, PDTM_R_WRPRE, &wrpre, now, reg[PDTM_T_WRPRE], group, bank, 0);
    set_timing(m, res, PDTM_R_PPD, &rk->pre, now, reg[PDTM_T_PPD], group, bank);
  }

  /* same bank group */
  if (cmd == PDTM_CMD_RD) {
    set_timing(m, res, PDTM_R_CCD_L, &gp->rd, now, reg[PDTM_T_CCD_L], group, bank);
    set_timing(m, res, PDTM_R_WTR_L, &gp->wr, now, reg[PDTM_T_WTR_L], group, bank);
  }
  if (cmd == PDTM_CMD_WR) {
    set_timing(m, res, PDTM_R_CCD_L_WR, &gp->wr, now, reg[PDTM_T_CCD_L_WR], group, bank);
  }
  if (cmd == PDTM_CMD_ACT) {
    set_timing(m, res, PDTM_R_RRD_L, &gp->act, now, reg[PDTM_T_RRD_L], group, bank);
  }

  /* other bank groups and the whole rank */
  if (cmd == PDTM_CMD_RD || cmd == PDTM_CMD_WR || cmd == PDTM_CMD_ACT) {
    agg_t rd, wr, act, rd_all;
    agg_init(&rd);
    agg_init(&wr);
    agg_init(&act);
    agg_init(&rd_all);
    for (g = 0; g < m->num_groups; g++) {
      agg_add(&rd_all, &rk->group[g].rd, rk->unknown_since, group, bank);
      if (g == group) {
        continue;
      }
      agg_add(&rd, &rk->group[g].rd, rk->unknown_since, group, bank);
      agg_add(&wr, &rk->group[g].wr, rk->unknown_since, group, bank);
      agg_add(&act, &rk->group[g].act, rk->unknown_since, group, bank);
    }
    if (cmd == PDTM_CMD_RD) {
      set_timing_agg(m, res, PDTM_R_CCD_S, &rd, now, reg[PDTM_T_CCD_S], group, bank, 1);
      set_timing_agg(m, res, PDTM_R_WTR_S, &wr, now, reg[PDTM_T_WTR_S], group, bank, 1);
    } else if (cmd == PDTM_CMD_WR) {
      set_timing_agg(m, res, PDTM_R_CCD_S_WR, &wr, now, reg[PDTM_T_CCD_S_WR], group, bank, 1);
      set_timing_agg(m, res, PDTM_R_RTW, &rd_all, now, reg[PDTM_T_RTW], group, bank, 1);
    } else {
      set_timing_agg(m, res, PDTM_R_RRD_S, &act, now, reg[PDTM_T_RRD_S], group, bank, 1);
      if (rule_on(m, PDTM_R_FAW)) {
        if (rk->act_count < 4) {
          res[PDTM_R_FAW].state = ST_SKIP;
        } else {
          set_timing(m, res, PDTM_R_FAW, &rk->act_hist[3], now, reg[PDTM_T_FAW], group, bank);
        }
      }
    }
  }

  /* other ranks of the subchannel */
  if (cmd == PDTM_CMD_RD || cmd == PDTM_CMD_WR) {
    agg_t rd, wr;
    agg_init(&rd);
    agg_init(&wr);
    for (q = 0; q < m->num_ranks; q++) {
      rank_t *other = &sc->rank[q];
      if (q == rank) {
        continue;
      }
      for (g = 0; g < m->num_groups; g++) {
        agg_add(&rd, &other->group[g].rd, other->unknown_since, group, bank);
        agg_add(&wr, &other->group[g].wr, other->unknown_since, group, bank);
      }
    }
    if (cmd == PDTM_CMD_RD) {
      set_timing_agg(m, res, PDTM_R_RR_RANK, &rd, now, reg[PDTM_T_RR_RANK], group, bank, 1);
      set_timing_agg(m, res, PDTM_R_WR_RANK, &wr, now, reg[PDTM_T_WR_RANK], group, bank, 1);
    } else {
      set_timing_agg(m, res, PDTM_R_WW_RANK, &wr, now, reg[PDTM_T_WW_RANK], group, bank, 1);
      set_timing_agg(m, res, PDTM_R_RW_RANK, &rd, now, reg[PDTM_T_RW_RANK], group, bank, 1);
    }
  }

  /* mode registers and power states */
  set_timing(m, res, PDTM_R_MRD, &rk->mrw, now, reg[PDTM_T_MRD], group, bank);
  set_timing(m, res, PDTM_R_MRR, &rk->mrr, now, reg[PDTM_T_MRR], group, bank);
  set_timing(m, res, PDTM_R_XP, &rk->pdx, now, reg[PDTM_T_XP], group, bank);
  set_timing(m, res, PDTM_R_XS, &rk->srx, now, reg[PDTM_T_XS], group, bank);
  if (cmd == PDTM_CMD_PDX) {
    set_timing(m, res, PDTM_R_PD, &rk->pde, now, reg[PDTM_T_PD], group, bank);
  }
  if (cmd == PDTM_CMD_SRX) {
    set_timing(m, res, PDTM_R_CSL, &rk->sre, now, reg[PDTM_T_CSL], group, bank);
  }
}

static void raa_lower(model_t *m, rank_t *rk, int cmd, int group, int bank, int64_t amount)
{
  int g, b;
  for (g = 0; g < m->num_groups; g++) {
    for (b = 0; b < m->num_banks; b++) {
      if (covered(m, cmd, group, bank, g, b)) {
        bank_t *cb = &rk->bank[g][b];
        cb->raa = cb->raa > amount ? cb->raa - amount : 0;
      }
    }
  }
}

static void update_state(model_t *m, int s, int cmd, int ap, int rank, int group, int bank,
                         int addr, uint64_t now)
{
  rank_t *rk = &m->subch[s].rank[rank];
  bank_t *bk = &rk->bank[group][bank];
  group_t *gp = &rk->group[group];
  ref_t self = make_ref(now, cmd, ap);
  int g, b, i;

  rk->power_known = 1;
  if (cmd == PDTM_CMD_SRE) {
    rk->power = POWER_SELF_REFRESH;
    rk->power_entry = self;
  } else if (cmd == PDTM_CMD_PDE) {
    rk->power = POWER_DOWN;
    rk->power_entry = self;
  } else {
    rk->power = POWER_ACTIVE;
  }

  switch (cmd) {
    case PDTM_CMD_ACT:
      bk->open_known = 1;
      bk->open = 1;
      bk->row = (uint32_t)addr & 0x3FFFFu;
      bk->act = self;
      bk->rd_open.known = 0;
      bk->wr_open.known = 0;
      bk->raa++;
      gp->act = self;
      for (i = 3; i > 0; i--) {
        rk->act_hist[i] = rk->act_hist[i - 1];
      }
      rk->act_hist[0] = self;
      if (rk->act_count < 4) {
        rk->act_count++;
      }
      break;
    case PDTM_CMD_RD:
    case PDTM_CMD_WR:
      if (cmd == PDTM_CMD_RD) {
        gp->rd = self;
      } else {
        gp->wr = self;
      }
      if (bk->open_known && bk->open) {
        if (cmd == PDTM_CMD_RD) {
          bk->rd_open = self;
        } else {
          bk->wr_open = self;
        }
      }
      if (ap) {
        bk->open_known = 1;
        bk->open = 0;
        bk->closer = self;
      }
      break;
    case PDTM_CMD_PREAB:
    case PDTM_CMD_PRESB:
    case PDTM_CMD_PREPB:
      for (g = 0; g < m->num_groups; g++) {
        for (b = 0; b < m->num_banks; b++) {
          bank_t *cb = &rk->bank[g][b];
          if (!covered(m, cmd, group, bank, g, b)) {
            continue;
          }
          /* a bank of unknown state may have been closed earlier, so its closer stays unknown */
          if (!cb->open_known) {
            cb->open_known = 1;
            cb->open = 0;
            cb->closer.known = 0;
          } else if (cb->open) {
            cb->open = 0;
            cb->closer = make_ref(now, cmd, 0);
          }
        }
      }
      rk->pre = self;
      break;
    case PDTM_CMD_REFAB:
      raa_lower(m, rk, cmd, group, bank, m->reg[PDTM_T_RAA_REF_DEC]);
      rk->refab = self;
      rk->set_known = 1;
      rk->set_mask = 0;
      refresh_done(m, rk, &self);
      break;
    case PDTM_CMD_REFSB:
      raa_lower(m, rk, cmd, group, bank, m->reg[PDTM_T_RAA_REF_DEC]);
      rk->refsb[bank] = self;
      if (rk->set_known) {
        unsigned full = (1u << m->num_banks) - 1u;
        rk->set_ref[bank] = self;
        if (!((rk->set_mask >> bank) & 1u)) {
          rk->set_mask |= 1u << bank;
          if (rk->set_mask == full) {
            rk->set_mask = 0;
            refresh_done(m, rk, &self);
          }
        }
      }
      break;
    case PDTM_CMD_RFMAB:
      raa_lower(m, rk, cmd, group, bank, m->reg[PDTM_T_RAAIMT]);
      rk->rfmab = self;
      break;
    case PDTM_CMD_RFMSB:
      raa_lower(m, rk, cmd, group, bank, m->reg[PDTM_T_RAAIMT]);
      rk->rfmsb[bank] = self;
      break;
    case PDTM_CMD_MRW:
      rk->mrw = self;
      break;
    case PDTM_CMD_MRR:
      rk->mrr = self;
      break;
    case PDTM_CMD_SRE:
      rk->sre = self;
      break;
    case PDTM_CMD_SRX:
      rk->srx = self;
      break;
    case PDTM_CMD_PDE:
      rk->pde = self;
      break;
    case PDTM_CMD_PDX:
      rk->pdx = self;
      break;
    default:
      break;
  }
}

/* instances */

int pdtm_new(int num_subch, int num_ranks, int num_groups, int num_banks, int ts_width)
{
  int h;
  model_t *m;
  if (num_subch < 1 || num_subch > PDTM_MAX_SUBCH || num_ranks < 1 ||
      num_ranks > PDTM_MAX_RANKS || num_groups < 1 || num_groups > PDTM_MAX_GROUPS ||
      num_banks < 1 || num_banks > PDTM_MAX_BANKS || ts_width < 1 || ts_width > 64) {
    fprintf(stderr, "pd_timing_model: bad geometry\n");
    return -1;
  }
  for (h = 0; h < MAX_MODELS; h++) {
    if (models[h] == NULL) {
      break;
    }
  }
  if (h == MAX_MODELS) {
    return -1;
  }
  m = (model_t *)calloc(1, sizeof(model_t));
  if (m == NULL) {
    return -1;
  }
  m->used = 1;
  m->num_subch = num_subch;
  m->num_ranks = num_ranks;
  m->num_groups = num_groups;
  m->num_banks = num_banks;
  m->ts_width = ts_width;
  m->ts_mask = ts_width >= 64 ? UINT64_MAX : ((uint64_t)1 << ts_width) - 1u;
  m->rule_enable = UINT64_MAX;
  m->margin_mask = UINT64_MAX;
  m->enable = 1;
  model_init_state(m);
  models[h] = m;
  return h;
}

void pdtm_free(int handle)
{
  model_t *m = get(handle);
  if (m != NULL) {
    free(m->loads);
    free(m);
    models[handle] = NULL;
  }
}

void pdtm_reset(int handle)
{
  model_t *m = get(handle);
  if (m == NULL) {
    return;
  }
  model_init_state(m);
  m->event_count = 0;
  m->pair_count = 0;
  m->sample_valid = 0;
  m->skipped_inc = 0;
  memset(m->viol_inc, 0, sizeof(m->viol_inc));
}

void pdtm_set_timing(int handle, int reg, int value)
{
  model_t *m = get(handle);
  int s, r;
  if (m == NULL || reg < 0 || reg >= PDTM_NUM_REGS) {
    return;
  }
  m->reg[reg] = value & 0xFFFF;

  /* a tREFI of zero voids every stored rise until a command reads a nonzero one */
  if (reg == PDTM_T_REFI && m->reg[reg] == 0) {
    for (s = 0; s < m->num_subch; s++) {
      m->subch[s].paused = 1;
      for (r = 0; r < PDTM_MAX_RANKS; r++) {
        m->subch[s].rank[r].next_rise = NO_TIME;
      }
    }
  }
}

void pdtm_set_rule_enable(int handle, long long mask)
{
  model_t *m = get(handle);
  if (m != NULL) {
    m->rule_enable = (uint64_t)mask;
  }
}

void pdtm_set_margin_mask(int handle, long long mask)
{
  model_t *m = get(handle);
  if (m != NULL) {
    m->margin_mask = (uint64_t)mask;
  }
}

void pdtm_set_enable(int handle, int enable)
{
  model_t *m = get(handle);
  int s, r;
  if (m == NULL) {
    return;
  }
  if (enable && !m->enable) {
    for (s = 0; s < m->num_subch; s++) {
      subch_t *sc = &m->subch[s];
      for (r = 0; r < PDTM_MAX_RANKS; r++) {
        rank_unknown(m, &sc->rank[r], sc->last_seen);
      }
      sc->pending_count = 0;
    }
  }
  m->enable = enable != 0;
}

/* one clock */

void pdtm_clock_begin(int handle)
{
  model_t *m = get(handle);
  if (m == NULL) {
    return;
  }
  m->event_count = 0;
  m->pair_count = 0;
  m->skipped_inc = 0;
  m->sample_valid = 0;
  m->tie_count = 0;
  memset(m->viol_inc, 0, sizeof(m->viol_inc));
}

void pdtm_load(int handle, long long load_itime, long long load_ts)
{
  model_t *m = get(handle);
  if (m == NULL) {
    return;
  }
  if (m->load_count > 0 && (uint64_t)load_itime <= m->loads[m->load_count - 1].itime) {
    error(m, "time load not after the previous one");
    return;
  }
  if (m->load_count == m->load_capacity) {
    size_t capacity = m->load_capacity == 0 ? 64 : 2 * m->load_capacity;
    load_t *grown = (load_t *)realloc(m->loads, capacity * sizeof(load_t));
    if (grown == NULL) {
      error(m, "no memory for time loads");
      return;
    }
    m->loads = grown;
    m->load_capacity = capacity;
  }
  m->loads[m->load_count].itime = (uint64_t)load_itime;
  m->loads[m->load_count].offset = ((uint64_t)load_ts - (uint64_t)load_itime) & m->ts_mask;
  m->load_count++;
}

void pdtm_drop(int handle, int subch, int ranks, long long first_itime, long long last_itime)
{
  model_t *m = get(handle);
  subch_t *sc;
  uint64_t clock;
  int held, i, j;
  if (m == NULL || subch < 0 || subch >= m->num_subch) {
    return;
  }
  sc = &m->subch[subch];
  if (last_itime > sc->last_seen) {
    sc->last_seen = last_itime;
  }
  if (!m->enable) {
    return;
  }
  /* Up to eight clocks of drops are held. A drop of another clock that finds eight held joins, for its
     rank, the rank's merged span that the skid buffer has not yet released past. */
  clock = (uint64_t)first_itime / 8u;
  held = 0;
  for (i = 0; i < sc->pending_count; i++) {
    if (sc->pending[i].merged) {
      continue;
    }
    if (sc->pending[i].first / 8u == clock) {
      held = -1;
      break;
    }
    for (j = 0; j < i; j++) {
      if (!sc->pending[j].merged && sc->pending[j].first / 8u == sc->pending[i].first / 8u) {
        break;
      }
    }
    if (j == i) {
      held++;
    }
  }
  if (held >= 8) {
    for (i = 0; i < sc->pending_count; i++) {
      if (sc->pending[i].merged && sc->pending[i].ranks == ranks) {
        sc->pending[i].last = (uint64_t)last_itime;
        return;
      }
    }
  }
  if (sc->pending_count == MAX_PENDING) {
    error(m, "too many pending drops");
    return;
  }
  sc->pending[sc->pending_count].ranks = ranks;
  sc->pending[sc->pending_count].first = (uint64_t)first_itime;
  sc->pending[sc->pending_count].last = (uint64_t)last_itime;
  sc->pending[sc->pending_count].merged = held >= 8;
  sc->pending_count++;
}

int pdtm_command(int handle, int subch, int lane, int cmd, int ap, int rank, int group, int bank,
                 int addr, long long itime, long long ts, int *row_known, int *row)
{
  model_t *m = get(handle);
  subch_t *sc;
  rank_t *rk;
  bank_t *bk;
  result_t res[PDTM_NUM_RULES];
  uint64_t now = (uint64_t)itime;
  uint64_t others = 0;
  int first_rule = -1;
  int i;

  *row_known = 0;
  *row = 0;
  if (m == NULL || subch < 0 || subch >= m->num_subch) {
    return 0;
  }
  sc = &m->subch[subch];
  if (rank < 0 || rank >= m->num_ranks || group < 0 || group >= m->num_groups || bank < 0 ||
      bank >= m->num_banks) {
    error(m, "command outside the build's ranks, bank groups or banks");
    return 0;
  }
  if ((int64_t)itime <= sc->last_lane) {
    error(m, "lanes out of time order");
  }
  sc->last_lane = itime;
  if (itime > sc->last_seen) {
    sc->last_seen = itime;
  }
  memset(m->last, 0, sizeof(m->last));
  if (!m->enable) {
    return 0;
  }

  advance(m, subch, now, now);

  if (sc->paused && refresh_interval(m) > 0) {
    for (i = 0; i < m->num_ranks; i++) {
      if (sc->rank[i].started) {
        sc->rank[i].next_rise = now + (uint64_t)refresh_interval(m);
      }
    }
    sc->paused = 0;
  }

  rk = &sc->rank[rank];
  bk = &rk->bank[group][bank];
  if ((cmd == PDTM_CMD_RD || cmd == PDTM_CMD_WR) && bk->open_known && bk->open) {
    *row_known = 1;
    *row = (int)bk->row;
  }
  if (!is_known_cmd(cmd)) {
    return 0;
  }

  memset(res, 0, sizeof(res));
  check_command(m, subch, cmd, rank, group, bank, now, res);

  for (i = 0; i < PDTM_NUM_RULES; i++) {
    result_t *r = &res[i];
    if (r->state == ST_PASS || r->state == ST_FAIL) {
      beyond_horizon(r, i, now);
    }
    if (r->state == ST_SKIP) {
      m->skipped_inc++;
      m->skipped_total++;
    } else if (r->state == ST_PASS || r->state == ST_FAIL) {
      m->checked_total[i]++;
      if (i >= PDTM_R_REF_POSTPONE) {
        int64_t margin = i <= PDTM_R_RAA_MMT ? r->programmed - r->measured
                                             : r->measured - r->programmed;
        add_pair(m, i, subch, rank, r->group, r->bank, margin, now, (uint64_t)ts);
      }
    }
    if (r->state == ST_FAIL) {
      m->viol_inc[i]++;
      m->viol_total[i]++;
      if (first_rule < 0) {
        first_rule = i;
      } else {
        others |= (uint64_t)1 << i;
      }
    }
    m->last[i] = *r;
  }

  if (first_rule >= 0) {
    event_t *e = new_event(m);
    result_t *r = &res[first_rule];
    if (e != NULL) {
      e->subch = subch;
      e->lane = lane;
      e->rule = first_rule;
      e->others = others;
      e->rank = rank;
      e->group = r->group;
      e->bank = r->bank;
      e->first_cmd = r->ref.cmd;
      e->second_cmd = cmd;
      fill_times(m, e, r->ref.t, now, (uint64_t)ts);
      e->measured = sat_spacing(r->measured);
      e->programmed = (uint32_t)r->programmed;
    }
  }

  update_state(m, subch, cmd, ap, rank, group, bank, addr, now);

  /* a command inside its rank's drop span leaves the rank unknown */
  if (sc->span_active[rank]) {
    if (now <= sc->span_last[rank]) {
      rank_unknown(m, rk, (int64_t)sc->span_last[rank]);
    } else {
      sc->span_active[rank] = 0;
    }
  }
  return first_rule >= 0 ? 1 : 0;
}

void pdtm_released(int handle, int subch, long long released)
{
  model_t *m = get(handle);
  if (m == NULL || subch < 0 || subch >= m->num_subch || !m->enable) {
    return;
  }
  advance(m, subch, (uint64_t)released, (uint64_t)released + 1u);
}

static int pair_less(const pair_t *a, const pair_t *b)
{
  unsigned tag_a, tag_b;
  if (a->margin != b->margin) {
    return a->margin < b->margin;
  }
  tag_a = ((unsigned)a->rule << 12) | ((unsigned)a->subch << 9) | ((unsigned)a->rank << 5) |
          ((unsigned)a->group << 2) | (unsigned)a->bank;
  tag_b = ((unsigned)b->rule << 12) | ((unsigned)b->subch << 9) | ((unsigned)b->rank << 5) |
          ((unsigned)b->group << 2) | (unsigned)b->bank;
  return tag_a < tag_b;
}

static int pair_same(const pair_t *a, const pair_t *b)
{
  return !pair_less(a, b) && !pair_less(b, a);
}

static int pair_order(const void *x, const void *y)
{
  const pair_t *a = (const pair_t *)x;
  const pair_t *b = (const pair_t *)y;
  if (a->itime != b->itime) {
    return a->itime < b->itime ? -1 : 1;
  }
  if (a->subch != b->subch) {
    return a->subch < b->subch ? -1 : 1;
  }
  return a->order < b->order ? -1 : (a->order > b->order ? 1 : 0);
}

void pdtm_clock_end(int handle)
{
  model_t *m = get(handle);
  int i;
  if (m == NULL) {
    return;
  }

  /* per-rule minimum, earliest pair first */
  qsort(m->pairs, (size_t)m->pair_count, sizeof(pair_t), pair_order);
  for (i = 0; i < m->pair_count; i++) {
    pair_t *p = &m->pairs[i];
    min_t *mm = &m->min[p->rule];
    if (!mm->valid || p->margin < mm->margin) {
      mm->valid = 1;
      mm->margin = p->margin;
      mm->subch = p->subch;
      mm->rank = p->rank;
      mm->group = p->group;
      mm->bank = p->bank;
      mm->ts = p->ts;
    }
  }

  /* margin sample of the clock */
  m->sample_valid = 0;
  m->tie_count = 0;
  for (i = 0; i < m->pair_count; i++) {
    pair_t *p = &m->pairs[i];
    if (!((m->margin_mask >> p->rule) & 1u)) {
      continue;
    }
    if (!m->sample_valid || pair_less(p, &m->sample)) {
      m->sample_valid = 1;
      m->sample = *p;
      m->tie_count = 0;
    }
    if (pair_same(p, &m->sample) && m->tie_count < MAX_TIES) {
      m->tie_ts[m->tie_count++] = p->ts;
    }
  }
}

/* read-back */

int pdtm_event_count(int handle)
{
  model_t *m = get(handle);
  return m == NULL ? 0 : m->event_count;
}

void pdtm_event(int handle, int index, int *subch, int *lane, int *rule, long long *others,
                int *rank, int *group, int *bank, int *first_cmd, int *second_cmd,
                long long *first_itime, long long *second_itime, long long *first_ts,
                long long *second_ts, int *straddle, int *measured, int *programmed)
{
  model_t *m = get(handle);
  const event_t *e;
  if (m == NULL || index < 0 || index >= m->event_count) {
    return;
  }
  e = &m->events[index];
  *subch = e->subch;
  *lane = e->lane;
  *rule = e->rule;
  *others = (long long)e->others;
  *rank = e->rank;
  *group = e->group;
  *bank = e->bank;
  *first_cmd = e->first_cmd;
  *second_cmd = e->second_cmd;
  *first_itime = (long long)e->first_itime;
  *second_itime = (long long)e->second_itime;
  *first_ts = (long long)e->first_ts;
  *second_ts = (long long)e->second_ts;
  *straddle = e->straddle;
  *measured = (int)e->measured;
  *programmed = (int)e->programmed;
}

int pdtm_viol_inc(int handle, int rule)
{
  model_t *m = get(handle);
  return (m == NULL || rule < 0 || rule >= PDTM_NUM_RULES) ? 0 : m->viol_inc[rule];
}

int pdtm_skipped_inc(int handle)
{
  model_t *m = get(handle);
  return m == NULL ? 0 : m->skipped_inc;
}

long long pdtm_viol_total(int handle, int rule)
{
  model_t *m = get(handle);
  return (m == NULL || rule < 0 || rule >= PDTM_NUM_RULES) ? 0 : m->viol_total[rule];
}

long long pdtm_skipped_total(int handle)
{
  model_t *m = get(handle);
  return m == NULL ? 0 : m->skipped_total;
}

long long pdtm_checked_total(int handle, int rule)
{
  model_t *m = get(handle);
  return (m == NULL || rule < 0 || rule >= PDTM_NUM_RULES) ? 0 : m->checked_total[rule];
}

long long pdtm_error_count(int handle)
{
  model_t *m = get(handle);
  return m == NULL ? 1 : m->errors;
}

int pdtm_min_margin(int handle, int rule, int *margin, int *subch, int *rank, int *group,
                    int *bank, long long *ts)
{
  model_t *m = get(handle);
  const min_t *mm;
  if (m == NULL || rule < 0 || rule >= PDTM_NUM_RULES) {
    return 0;
  }
  mm = &m->min[rule];
  *margin = (int)mm->margin;
  *subch = mm->subch;
  *rank = mm->rank;
  *group = mm->group;
  *bank = mm->bank;
  *ts = (long long)mm->ts;
  return mm->valid;
}

void pdtm_min_clear(int handle, int rule)
{
  model_t *m = get(handle);
  if (m != NULL && rule >= 0 && rule < PDTM_NUM_RULES) {
    m->min[rule].valid = 0;
  }
}

int pdtm_margin_sample(int handle, int *margin, int *rule, int *subch, int *rank, int *group,
                       int *bank, long long *ts, int *ties)
{
  model_t *m = get(handle);
  if (m == NULL || !m->sample_valid) {
    *ties = 0;
    return 0;
  }
  *margin = (int)m->sample.margin;
  *rule = m->sample.rule;
  *subch = m->sample.subch;
  *rank = m->sample.rank;
  *group = m->sample.group;
  *bank = m->sample.bank;
  *ts = (long long)m->sample.ts;
  *ties = m->tie_count;
  return 1;
}

int pdtm_margin_sample_tie(int handle, int index, long long *ts)
{
  model_t *m = get(handle);
  if (m == NULL || index < 0 || index >= m->tie_count) {
    return 0;
  }
  *ts = (long long)m->tie_ts[index];
  return 1;
}

int pdtm_last_check(int handle, int rule, int *margin)
{
  model_t *m = get(handle);
  const result_t *r;
  *margin = 0;
  if (m == NULL || rule < 0 || rule >= PDTM_NUM_RULES) {
    return ST_NONE;
  }
  r = &m->last[rule];
  if (r->state == ST_PASS || r->state == ST_FAIL) {
    if (rule <= PDTM_R_ILL_REFSB_SET) {
      *margin = 0;
    } else if (rule <= PDTM_R_RAA_MMT) {
      *margin = (int)sat_margin(r->programmed - r->measured);
    } else {
      *margin = (int)sat_margin(r->measured - r->programmed);
    }
  }
  return r->state;
}

long long pdtm_last_skips(int handle)
{
  model_t *m = get(handle);
  uint64_t mask = 0;
  int i;
  if (m == NULL) {
    return 0;
  }
  for (i = 0; i < PDTM_NUM_RULES; i++) {
    if (m->last[i].state == ST_SKIP) {
      mask |= (uint64_t)1 << i;
    }
  }
  return (long long)mask;
}

int pdtm_debt(int handle, int subch, int rank, long long *debt)
{
  model_t *m = get(handle);
  const rank_t *rk;
  *debt = 0;
  if (m == NULL || subch < 0 || subch >= m->num_subch || rank < 0 || rank >= m->num_ranks) {
    return 0;
  }
  rk = &m->subch[subch].rank[rank];
  *debt = rk->low;
  return rk->started && rk->low == rk->high && !rk->skip && !rk->held;
}

int pdtm_debt_bounds(int handle, int subch, int rank, long long *low, int *skip, long long *high,
                     int *held)
{
  model_t *m = get(handle);
  const rank_t *rk;
  *low = 0;
  *skip = 0;
  *high = 0;
  *held = 0;
  if (m == NULL || subch < 0 || subch >= m->num_subch || rank < 0 || rank >= m->num_ranks) {
    return 0;
  }
  rk = &m->subch[subch].rank[rank];
  *low = rk->low;
  *skip = rk->skip;
  *high = rk->high;
  *held = rk->held;
  return rk->started;
}

int pdtm_raa(int handle, int subch, int rank, int group, int bank)
{
  model_t *m = get(handle);
  if (m == NULL || subch < 0 || subch >= m->num_subch || rank < 0 || rank >= m->num_ranks ||
      group < 0 || group >= m->num_groups || bank < 0 || bank >= m->num_banks) {
    return 0;
  }
  return (int)m->subch[subch].rank[rank].bank[group][bank].raa;
}
