#include "pd_timing_model.h"

#include <stdio.h>
#include <string.h>

#include "test_check.h"

#define MAX_SEEN 64
#define REFI 1000

typedef struct {
  int rule;
  int first_cmd;
  int second_cmd;
  long long first_itime;
  long long second_itime;
  long long first_ts;
  int straddle;
  int measured;
  int programmed;
} seen_t;

static seen_t seen[MAX_SEEN];
static int seen_count;
static long long now_released;

static void collect(int h)
{
  int i, count = pdtm_event_count(h);
  for (i = 0; i < count; i++) {
    int subch, lane, rule, rank, group, bank, first_cmd, second_cmd, straddle, measured,
        programmed;
    long long others, first_itime, second_itime, first_ts, second_ts;
    pdtm_event(h, i, &subch, &lane, &rule, &others, &rank, &group, &bank, &first_cmd,
               &second_cmd, &first_itime, &second_itime, &first_ts, &second_ts, &straddle,
               &measured, &programmed);
    if (seen_count < MAX_SEEN) {
      seen_t *e = &seen[seen_count];
      e->rule = rule;
      e->first_cmd = first_cmd;
      e->second_cmd = second_cmd;
      e->first_itime = first_itime;
      e->second_itime = second_itime;
      e->first_ts = first_ts;
      e->straddle = straddle;
      e->measured = measured;
      e->programmed = programmed;
    }
    seen_count++;
  }
}

/* one command on subchannel 0 in a clock of its own */
static void command(int h, int cmd, int rank, int group, int bank, long long itime)
{
  int row_known, row;
  pdtm_clock_begin(h);
  pdtm_command(h, 0, 0, cmd, 0, rank, group, bank, 0, itime, itime, &row_known, &row);
  pdtm_released(h, 0, itime + 1);
  pdtm_clock_end(h);
  collect(h);
  now_released = itime + 1;
}

/* released time moved up to and including t, in steps of one clock */
static void rises_to(int h, long long t)
{
  while (now_released <= t) {
    long long next = now_released + 8 < t + 1 ? now_released + 8 : t + 1;
    pdtm_clock_begin(h);
    pdtm_released(h, 0, next);
    pdtm_clock_end(h);
    collect(h);
    now_released = next;
  }
}

static int setup(int postpone, int pullin)
{
  int h = pdtm_new(1, 2, 2, 2, 48);
  pdtm_set_timing(h, PDTM_T_REFI, REFI);
  pdtm_set_timing(h, PDTM_T_REF_POSTPONE, postpone);
  pdtm_set_timing(h, PDTM_T_REF_PULLIN, pullin);
  /* registers first, then the enable, as software does it */
  pdtm_set_enable(h, 0);
  pdtm_set_enable(h, 1);
  seen_count = 0;
  now_released = 0;
  return h;
}

static int debt_of(int h, int rank, long long *debt)
{
  return pdtm_debt(h, 0, rank, debt);
}

static void bounds(int h, int rank, int started, long long low, int skip, long long high, int held,
                   const char *where)
{
  long long got_low, got_high;
  int got_skip, got_held;
  int got_started = pdtm_debt_bounds(h, 0, rank, &got_low, &got_skip, &got_high, &got_held);
  CHECK(got_started == started && got_low == low && got_skip == skip && got_high == high &&
            got_held == held,
        "%s: started %d low %lld skip %d high %lld held %d, expected %d %lld %d %lld %d", where,
        got_started, got_low, got_skip, got_high, got_held, started, low, skip, high, held);
}

/* the first refresh after the reset starts the bounds, with no pull-in check */
static void test_start(void)
{
  int h = setup(4, 4);
  int margin;
  bounds(h, 0, 0, -4, 0, 4, 1, "after the enable");
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  bounds(h, 0, 1, -4, 0, 4, 0, "after the first REFab");
  CHECK((pdtm_last_skips(h) >> PDTM_R_REF_PULLIN) & 1, "the first REFab's pull-in check is not skipped");
  CHECK(pdtm_checked_total(h, PDTM_R_REF_PULLIN) == 0, "a pull-in check was counted");
  rises_to(h, 1100);
  bounds(h, 0, 1, -3, 0, 4, 1, "after the first rise");
  CHECK(pdtm_checked_total(h, PDTM_R_REF_POSTPONE) == 1, "the first rise gave %lld pairs",
        pdtm_checked_total(h, PDTM_R_REF_POSTPONE));
  {
    int subch, rank, group, bank;
    long long ts;
    CHECK(pdtm_min_margin(h, PDTM_R_REF_POSTPONE, &margin, &subch, &rank, &group, &bank, &ts) &&
              margin == 7 && ts == 1100,
          "postponement margin %d at %lld, 7 at 1100 expected", margin, ts);
  }
  {
    long long debt;
    CHECK(!debt_of(h, 0, &debt), "the debt is known after one refresh");
    CHECK(!debt_of(h, 1, &debt), "the other rank's debt is known");
  }
  bounds(h, 1, 0, -4, 0, 4, 1, "the other rank");
  CHECK(seen_count == 0, "%d reports", seen_count);
  pdtm_free(h);
}

/* withheld refreshes are reported only when the low bound passes the limit */
static void test_postpone(void)
{
  int h = setup(4, 4);
  long long debt;
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  rises_to(h, 8100);
  bounds(h, 0, 1, 4, 0, 4, 1, "after eight rises");
  CHECK(seen_count == 0, "%d reports before the low bound passed the limit", seen_count);
  rises_to(h, 9099);
  CHECK(seen_count == 0, "a report before the ninth rise");
  rises_to(h, 9100);
  CHECK(seen_count == 1 && seen[0].rule == PDTM_R_REF_POSTPONE && seen[0].second_itime == 9100 &&
            seen[0].first_itime == 100 && seen[0].first_cmd == PDTM_CMD_REFAB &&
            seen[0].second_cmd == PDTM_CMD_NONE && seen[0].measured == 5 &&
            seen[0].programmed == 4,
        "ninth rise: %d reports, rule %d at %lld, first %lld, measured %d", seen_count,
        seen[0].rule, seen[0].second_itime, seen[0].first_itime, seen[0].measured);
  CHECK(pdtm_viol_total(h, PDTM_R_REF_POSTPONE) == 1, "postponement counted %lld times",
        pdtm_viol_total(h, PDTM_R_REF_POSTPONE));

  /* above the limit: no new report until the low bound comes back and rises past it */
  rises_to(h, 10100);
  CHECK(seen_count == 1, "a report at a low bound of 6");
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 10200);
  bounds(h, 0, 1, 5, 0, 4, 0, "refresh after the report");
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 10300);
  bounds(h, 0, 1, 4, 0, 3, 0, "second refresh after the report");
  CHECK(!debt_of(h, 0, &debt), "the debt is known with a gap of one");
  rises_to(h, 11100);
  CHECK(seen_count == 2 && seen[1].second_itime == 11100 && seen[1].first_itime == 10300 &&
            seen[1].measured == 5,
        "the second report: %d reports", seen_count);
  bounds(h, 0, 1, 5, 0, 4, 0, "after the second report");
  pdtm_free(h);
}

/* a refresh right after a report with the high bound held joins the bounds */
static void test_known_after_report(void)
{
  int h = setup(4, 4);
  long long debt;
  int i;
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  rises_to(h, 9100);
  CHECK(seen_count == 1, "%d reports at the ninth rise", seen_count);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 9200);
  bounds(h, 0, 1, 4, 0, 4, 0, "refresh after the report");
  CHECK(debt_of(h, 0, &debt) && debt == 4, "the debt is not known as 4");
  for (i = 0; i < 3; i++) {
    command(h, PDTM_CMD_REFAB, 0, 0, 0, 9300 + 100 * i);
  }
  rises_to(h, 10100);
  bounds(h, 0, 1, 2, 0, 2, 0, "known debt after three refreshes and a rise");
  CHECK(seen_count == 1, "reports of a known legal debt");
  rises_to(h, 12100);
  bounds(h, 0, 1, 4, 0, 4, 0, "known debt at the limit");
  rises_to(h, 13100);
  CHECK(seen_count == 2 && seen[1].second_itime == 13100 && seen[1].first_itime == 9500 &&
            seen[1].measured == 5,
        "known debt past the limit: %d reports", seen_count);
  pdtm_free(h);
}

/* a refresh exactly at the rise is applied first */
static void test_deadline(void)
{
  int h = setup(4, 4);
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  rises_to(h, 8100);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 9100);
  rises_to(h, 9100);
  bounds(h, 0, 1, 4, 0, 4, 1, "refresh at the deadline");
  CHECK(seen_count == 0, "a refresh at the deadline was reported");
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 10101);
  rises_to(h, 10101);
  CHECK(seen_count == 1 && seen[0].second_itime == 10100 && seen[0].first_itime == 9100,
        "a refresh one CK late was not reported at the rise");
  pdtm_free(h);
}

/* pulled-in refreshes: the low bound stops at the limit and skips its next rise */
static void test_pullin(void)
{
  int h = setup(4, 4);
  int margin, i;
  long long debt;
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 200);
  bounds(h, 0, 1, -4, 1, 3, 0, "one pulled-in refresh");
  CHECK(pdtm_last_check(h, PDTM_R_REF_PULLIN, &margin) == 2 && margin == 7,
        "pull-in check: margin %d, 4 - (-3) expected", margin);
  for (i = 0; i < 7; i++) {
    command(h, PDTM_CMD_REFAB, 0, 0, 0, 300 + 100 * i);
  }
  bounds(h, 0, 1, -4, 1, -4, 0, "eight pulled-in refreshes");
  CHECK(pdtm_last_check(h, PDTM_R_REF_PULLIN, &margin) == 2 && margin == 0,
        "pull-in at the limit: margin %d", margin);
  CHECK(seen_count == 0, "a pull-in at the limit was reported");
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 1050);
  CHECK(seen_count == 1 && seen[0].rule == PDTM_R_REF_PULLIN && seen[0].second_itime == 1050 &&
            seen[0].first_itime == 900 && seen[0].measured == 5 && seen[0].programmed == 4,
        "pull-in beyond the limit: %d reports, rule %d measured %d", seen_count, seen[0].rule,
        seen[0].measured);
  bounds(h, 0, 1, -4, 1, -5, 0, "after the pull-in report");

  /* a skipped rise is no checked pair */
  {
    long long pairs = pdtm_checked_total(h, PDTM_R_REF_POSTPONE);
    rises_to(h, 1100);
    CHECK(pdtm_checked_total(h, PDTM_R_REF_POSTPONE) == pairs, "the skipped rise was checked");
  }
  bounds(h, 0, 1, -4, 0, -4, 0, "after the skipped rise");
  CHECK(debt_of(h, 0, &debt) && debt == -4, "the debt is not known as -4");
  rises_to(h, 2100);
  bounds(h, 0, 1, -3, 0, -3, 0, "known debt after a rise");
  CHECK(seen_count == 1, "reports after the pull-in");
  pdtm_free(h);
}

/* a drop, an enable and a reset each make the bounds loose again */
static void test_points(void)
{
  int h = setup(4, 4);
  long long pairs;
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  command(h, PDTM_CMD_PREAB, 1, 0, 0, 150);
  command(h, PDTM_CMD_REFAB, 1, 0, 0, 200);
  rises_to(h, 3000);

  /* the drop sits ahead of the rise at its CK */
  pairs = pdtm_checked_total(h, PDTM_R_REF_POSTPONE);
  pdtm_clock_begin(h);
  pdtm_drop(h, 0, 1, 3100, 3102);
  pdtm_released(h, 0, 3101);
  pdtm_clock_end(h);
  now_released = 3101;
  CHECK(pdtm_checked_total(h, PDTM_R_REF_POSTPONE) == pairs, "the rise at the drop was checked");
  bounds(h, 0, 0, -4, 0, 4, 1, "rank 0 after its drop");
  rises_to(h, 3200);
  bounds(h, 1, 1, -1, 0, 4, 1, "rank 1 after the drop on rank 0");
  rises_to(h, 9000);
  bounds(h, 0, 0, -4, 0, 4, 1, "rank 0 long after its drop");
  CHECK(seen_count == 0, "reports after the drop");

  /* enable */
  pdtm_set_enable(h, 0);
  pdtm_set_enable(h, 1);
  bounds(h, 1, 0, -4, 0, 4, 1, "rank 1 after an enable");
  command(h, PDTM_CMD_REFAB, 1, 0, 0, 9500);
  bounds(h, 1, 1, -4, 0, 4, 0, "rank 1 restarted");
  CHECK((pdtm_last_skips(h) >> PDTM_R_REF_PULLIN) & 1, "pull-in checked after the enable");

  /* reset */
  pdtm_reset(h);
  now_released = 0;
  bounds(h, 1, 0, -4, 0, 4, 1, "rank 1 after a reset");
  pdtm_free(h);
}

/* a completed REFsb set is one refresh */
/* a drop of two ranks in one clock: each rank's drop sits at its own CK */
static void test_drop_ranks(void)
{
  int h = setup(0, 0);
  command(h, PDTM_CMD_PREAB, 1, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 1, 0, 0, 100);
  rises_to(h, 1090);
  CHECK(seen_count == 0, "a report before the rise");

  pdtm_clock_begin(h);
  pdtm_drop(h, 0, 1, 1095, 1095);
  pdtm_drop(h, 0, 2, 1105, 1105);
  pdtm_released(h, 0, 1106);
  pdtm_clock_end(h);
  collect(h);
  now_released = 1106;
  CHECK(seen_count == 1 && seen[0].rule == PDTM_R_REF_POSTPONE && seen[0].first_itime == 100 &&
            seen[0].second_itime == 1100 && seen[0].measured == 1 && seen[0].programmed == 0,
        "rank 1's rise between the drops of ranks 0 and 1 was not reported (%d events)",
        seen_count);
  bounds(h, 1, 0, 0, 0, 0, 1, "rank 1 after its drop");
  pdtm_free(h);
}

/* Rank 0 drops in clocks 10 to 17 fill the eight held clocks, so the drops of clocks 18 and 19 form a
   span. A PREab and an ACT of the rank released inside it leave the rank unknown, so the ACT's
   open-state check is skipped, and so is the open-state check of an ACT after the span. Between eight
   separate drops the PREab makes the banks known closed and both checks are made. */
static void span_case(int drops, int span)
{
  int h = setup(4, 4);
  int c, row_known, row;
  long long skips;
  pdtm_set_timing(h, PDTM_T_RP, 20);
  pdtm_set_rule_enable(h, (1LL << PDTM_R_RP) | (1LL << PDTM_R_ILL_ACT_OPEN));
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  for (c = 0; c < drops; c++) {
    pdtm_clock_begin(h);
    pdtm_drop(h, 0, 1, 8 * (10 + c), 8 * (10 + c));
    pdtm_released(h, 0, 60);
    pdtm_clock_end(h);
  }
  pdtm_clock_begin(h);
  pdtm_command(h, 0, 0, PDTM_CMD_PREAB, 0, 0, 0, 0, 0, 146, 146, &row_known, &row);
  pdtm_command(h, 0, 1, PDTM_CMD_ACT, 0, 0, 1, 1, 0, 148, 148, &row_known, &row);
  skips = pdtm_last_skips(h);
  pdtm_released(h, 0, 160);
  pdtm_clock_end(h);
  collect(h);
  now_released = 160;
  CHECK(seen_count == 0, "%d events for the ACT after the drops", seen_count);
  CHECK((skips >> PDTM_R_ILL_ACT_OPEN & 1) == span, "the ACT after %d drops skipped 0x%llx", drops,
        (unsigned long long)skips);

  /* the rank stays unknown after a span until a command makes a field known */
  command(h, PDTM_CMD_ACT, 0, 1, 0, 200);
  CHECK((pdtm_last_skips(h) >> PDTM_R_ILL_ACT_OPEN & 1) == span, "the ACT at 200 after %d drops skipped 0x%llx",
        drops, (unsigned long long)pdtm_last_skips(h));
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 300);
  command(h, PDTM_CMD_ACT, 0, 1, 0, 304);
  CHECK(seen_count == 1 && seen[0].rule == PDTM_R_RP && seen[0].measured == 4,
        "the ACT four CK after a PREab of an open bank was not reported (%d events, rule %d measured %d)",
        seen_count, seen[0].rule, seen[0].measured);
  pdtm_free(h);
}

static void test_drop_span(void)
{
  span_case(10, 1);
  span_case(8, 0);
}

static void test_refsb_set(void)
{
  int h = setup(4, 4);
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFSB, 0, 0, 0, 100);
  command(h, PDTM_CMD_REFSB, 0, 0, 1, 300);
  bounds(h, 0, 0, -4, 0, 4, 1, "REFsb set of unknown content");
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 500);
  bounds(h, 0, 1, -4, 0, 4, 0, "started by a REFab");
  rises_to(h, 2500);
  bounds(h, 0, 1, -2, 0, 4, 1, "two rises");
  command(h, PDTM_CMD_REFSB, 0, 0, 1, 2600);
  bounds(h, 0, 1, -2, 0, 4, 1, "half a set");
  command(h, PDTM_CMD_REFSB, 0, 0, 0, 2800);
  bounds(h, 0, 1, -3, 0, 4, 0, "a completed set");
  CHECK(seen_count == 0, "reports of legal REFsb sets");
  pdtm_free(h);
}

/* registers of zero: the bounds meet at the start and follow one debt */
static void test_zero_limits(void)
{
  int h = setup(0, 0);
  long long debt;
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  CHECK(debt_of(h, 0, &debt) && debt == 0, "the debt is not known as zero");
  rises_to(h, 1100);
  CHECK(seen_count == 1 && seen[0].rule == PDTM_R_REF_POSTPONE && seen[0].measured == 1,
        "a postponement of one was not reported");
  pdtm_free(h);
}

/* a tREFI from 1 to 127 is taken as 128, zero stops the rises */
static void test_short_interval(void)
{
  int h = setup(0, 0);
  pdtm_set_timing(h, PDTM_T_REFI, 100);
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  rises_to(h, 227);
  CHECK(seen_count == 0, "a rise before 128 CK");
  rises_to(h, 228);
  CHECK(seen_count == 1 && seen[0].second_itime == 228, "no rise at 128 CK");
  pdtm_free(h);

  h = setup(0, 0);
  pdtm_set_timing(h, PDTM_T_REFI, 128);
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  rises_to(h, 228);
  CHECK(seen_count == 1 && seen[0].second_itime == 228, "tREFI of 128 did not rise at 128 CK");
  pdtm_free(h);

  h = setup(0, 0);
  pdtm_set_timing(h, PDTM_T_REFI, 0);
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  rises_to(h, 100000);
  CHECK(seen_count == 0 && pdtm_checked_total(h, PDTM_R_REF_POSTPONE) == 0,
        "a tREFI of zero gave rises");
  pdtm_free(h);
}

/* A tREFI of zero voids the stored rise. Rises come back tREFI after the first command that
   reads a nonzero value, for a rank started before the pause and for one started in it. */
static void test_interval_pause(void)
{
  int h = setup(1, 0);
  pdtm_set_timing(h, PDTM_T_REFI, 128);
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  rises_to(h, 230);
  CHECK(pdtm_checked_total(h, PDTM_R_REF_POSTPONE) == 1, "no rise at 228");
  pdtm_set_timing(h, PDTM_T_REFI, 0);
  command(h, PDTM_CMD_PREAB, 1, 0, 0, 300);
  command(h, PDTM_CMD_REFAB, 1, 0, 0, 310);
  rises_to(h, 1000);
  CHECK(pdtm_checked_total(h, PDTM_R_REF_POSTPONE) == 1, "a rise while tREFI is zero");
  pdtm_set_timing(h, PDTM_T_REFI, 128);
  rises_to(h, 2000);
  CHECK(pdtm_checked_total(h, PDTM_R_REF_POSTPONE) == 1, "a rise before a command read tREFI");
  command(h, PDTM_CMD_MRR, 0, 0, 0, 2000);
  rises_to(h, 2127);
  CHECK(seen_count == 0 && pdtm_checked_total(h, PDTM_R_REF_POSTPONE) == 1,
        "a rise before 128 CK after the command");
  rises_to(h, 2128);
  CHECK(pdtm_checked_total(h, PDTM_R_REF_POSTPONE) == 3, "%lld rises up to 2128, 3 expected",
        pdtm_checked_total(h, PDTM_R_REF_POSTPONE));
  CHECK(seen_count == 1 && seen[0].second_itime == 2128 && seen[0].first_itime == 100 &&
            seen[0].measured == 2 && seen[0].programmed == 1,
        "rank 0 after the pause: %d reports", seen_count);
  rises_to(h, 2256);
  CHECK(seen_count == 2 && seen[1].second_itime == 2256 && seen[1].first_itime == 310 &&
            seen[1].measured == 2,
        "rank 1 after the pause: %d reports", seen_count);
  pdtm_free(h);
}

/* references 2^24 - 1 CK or more back are replaced by the time that far back */
static void test_horizon(void)
{
  const long long horizon = PDTM_HORIZON;
  long long act = 1000;
  long long t;
  int margin;
  int h = setup(0, 0);
  pdtm_set_timing(h, PDTM_T_REFI, 0);
  pdtm_set_timing(h, PDTM_T_RCD, 20);
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_ACT, 0, 0, 0, act);

  /* one CK inside the horizon the spacing is the true one */
  command(h, PDTM_CMD_RD, 0, 0, 0, act + horizon - 1);
  CHECK(pdtm_last_check(h, PDTM_R_RCD, &margin) == 2 && margin == horizon - 1 - 20,
        "RCD margin %d inside the horizon", margin);

  /* a timing rule beyond it reads 2^24 - 1 and its margin follows */
  command(h, PDTM_CMD_RD, 0, 0, 0, act + horizon + 500);
  CHECK(pdtm_last_check(h, PDTM_R_RCD, &margin) == 2 && margin == horizon - 20,
        "RCD margin %d beyond the horizon", margin);
  CHECK(seen_count == 0, "%d reports", seen_count);

  /* a legality report beyond it: time, timestamp and straddle from the replaced time */
  t = act + 2 * horizon + 1000;
  pdtm_load(h, act + 10, act + 10);
  pdtm_load(h, t - horizon + 1, t - horizon + 1);
  command(h, PDTM_CMD_ACT, 0, 0, 0, t);
  CHECK(seen_count == 1 && seen[0].rule == PDTM_R_ILL_ACT_OPEN &&
            seen[0].first_cmd == PDTM_CMD_ACT && seen[0].first_itime == t - horizon &&
            seen[0].first_ts == t - horizon && seen[0].measured == horizon &&
            seen[0].straddle == 1,
        "open ACT beyond the horizon: %d reports, first %lld ts %lld measured %d straddle %d",
        seen_count, seen[0].first_itime, seen[0].first_ts, seen[0].measured, seen[0].straddle);
  pdtm_free(h);

  /* a load between the true reference and the time that replaces it is no straddle */
  h = setup(0, 0);
  pdtm_set_timing(h, PDTM_T_REFI, 0);
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_ACT, 0, 0, 0, act);
  pdtm_load(h, act + 10, act + 10);
  command(h, PDTM_CMD_ACT, 0, 0, 0, act + horizon + 20);
  CHECK(seen_count == 1 && seen[0].first_itime == act + 20 && seen[0].measured == horizon &&
            seen[0].straddle == 0,
        "open ACT beyond the horizon: first %lld measured %d straddle %d", seen[0].first_itime,
        seen[0].measured, seen[0].straddle);
  pdtm_free(h);

  /* the refresh rules keep the true earlier refresh */
  h = setup(0, 0);
  pdtm_set_timing(h, PDTM_T_REFI, 0);
  command(h, PDTM_CMD_PREAB, 0, 0, 0, 50);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100);
  command(h, PDTM_CMD_REFAB, 0, 0, 0, 100 + horizon + 50);
  CHECK(seen_count == 1 && seen[0].rule == PDTM_R_REF_PULLIN && seen[0].first_itime == 100 &&
            seen[0].first_ts == 100 && seen[0].measured == 1,
        "pull-in beyond the horizon: %d reports, first %lld measured %d", seen_count,
        seen[0].first_itime, seen[0].measured);
  pdtm_free(h);
}

int main(void)
{
  test_start();
  test_postpone();
  test_known_after_report();
  test_deadline();
  test_pullin();
  test_points();
  test_drop_ranks();
  test_drop_span();
  test_refsb_set();
  test_zero_limits();
  test_short_interval();
  test_interval_pause();
  test_horizon();
  printf("%d checks, %d failures\n", checks, failures);
  return failures != 0;
}
