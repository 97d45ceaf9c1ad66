#include "pd_trigger_model.h"

#include <stdio.h>
#include <string.h>

#include "test_check.h"

#define CMD_ACT   1
#define CMD_RD    2
#define CMD_PREPB 6

#define COND_COMPARATOR 0x1
#define COND_VIOLATION  0x2
#define COND_CROSS      0x10
#define COND_COUNTER    0x80
#define COND_EXTERNAL   0x400
#define ACT_FIRE        0x10
#define ACT_RECORD      0x20

static uint32_t state_reg(int state, int word)
{
  return PD_TRIG_STATE0 + 64u * (uint32_t)state + (uint32_t)word;
}

/* comparator on command code and rank, any subchannel */
static void comparator(pd_trig_t *trig, int index, int cmd, int rank)
{
  uint32_t base = PD_TRIG_COMPARATOR0 + 32u * (uint32_t)index;
  uint32_t mask = 0x1F | (rank >= 0 ? 0xFu << 9 : 0);
  uint32_t match = (uint32_t)cmd | (rank >= 0 ? (uint32_t)rank << 9 : 0);
  pd_trig_write(trig, base + 0x0, cmd >= 0 ? mask : 0);
  pd_trig_write(trig, base + 0xC, cmd >= 0 ? match : 0);
  pd_trig_write(trig, base + 0x18, 0x8);
}

static void branch(pd_trig_t *trig, int state, int which, uint32_t select, uint32_t cond, uint32_t count,
                   uint32_t action)
{
  pd_trig_write(trig, state_reg(state, 16 * which + 0x0), select);
  pd_trig_write(trig, state_reg(state, 16 * which + 0x4), cond);
  pd_trig_write(trig, state_reg(state, 16 * which + 0x8), count);
  pd_trig_write(trig, state_reg(state, 16 * which + 0xC), action);
}

static uint64_t step_number;

/* a step with the commands of one tap clock, phases and subchannels given */
typedef struct {
  int subch;
  int phase;
  int cmd;
  int rank;
  uint64_t violations;
} cmd_t;

static int run_step(pd_trig_t *trig, const cmd_t *cmds, int count, int trig_in)
{
  uint64_t tap = step_number;
  pd_trig_step_begin(trig, step_number + 2, trig_in, 8 * tap + 7, 1000 + 8 * tap + 7);
  for (int i = 0; i < count; i++) {
    uint64_t itime = 8 * tap + (uint64_t)cmds[i].phase;
    pd_trig_command(trig, cmds[i].subch, cmds[i].cmd, 0, cmds[i].rank, 0, 0, 0x123, itime, 1000 + itime,
                    cmds[i].violations);
  }
  pd_trig_step_end(trig);
  step_number++;
  return pd_trig_fired(trig);
}

static int idle_steps(pd_trig_t *trig, int count)
{
  int fired = 0;
  for (int i = 0; i < count; i++) {
    fired += run_step(trig, NULL, 0, 0);
  }
  return fired;
}

static pd_trig_t *fresh(void)
{
  static pd_trig_t *trig;
  if (!trig) {
    trig = pd_trig_create(16, 32);
  }
  pd_trig_reset(trig);
  step_number = 0;
  return trig;
}

static void arm(pd_trig_t *trig)
{
  pd_trig_write(trig, PD_TRIG_SEQ_CTRL, 1);
}

static void test_two_step_one_clock(void)
{
  pd_trig_t *trig = fresh();
  pd_trig_record_t record;
  cmd_t same_clock[] = {{0, 0, CMD_PREPB, 0, 0}, {0, 4, CMD_ACT, 0, 0}};
  cmd_t other_order[] = {{1, 2, CMD_PREPB, 0, 0}, {0, 2, CMD_ACT, 0, 0}};
  cmd_t across[] = {{1, 2, CMD_PREPB, 0, 0}, {0, 3, CMD_ACT, 0, 0}};

  comparator(trig, 0, CMD_PREPB, 0);
  comparator(trig, 1, CMD_ACT, 0);
  branch(trig, 0, 0, 1u << 0, COND_COMPARATOR, 0, 1);
  branch(trig, 1, 0, 1u << 1, COND_COMPARATOR, 0, ACT_FIRE | 2);
  arm(trig);
  CHECK(run_step(trig, same_clock, 2, 0), "two steps in one clock did not fire");
  CHECK(pd_trig_record_out(trig, &record), "no trigger record");
  CHECK(record.source == 1 && record.state == 1 && record.branch == 0 && record.target == 2 && record.where == 0 &&
          record.ts == 1000 + 4,
        "record source %d state %d branch %d target %d where %d ts %llu", record.source, record.state, record.branch,
        record.target, record.where, (unsigned long long)record.ts);

  /* at one internal time subchannel 0 goes first, so the ACT precedes the PREpb */
  trig = fresh();
  comparator(trig, 0, CMD_PREPB, 0);
  comparator(trig, 1, CMD_ACT, 0);
  branch(trig, 0, 0, 1u << 0, COND_COMPARATOR, 0, 1);
  branch(trig, 1, 0, 1u << 1, COND_COMPARATOR, 0, ACT_FIRE | 2);
  arm(trig);
  CHECK(!run_step(trig, other_order, 2, 0), "ACT before PREpb in record order fired");
  CHECK(pd_trig_state(trig) == 1, "state %d after the PREpb", pd_trig_state(trig));
  CHECK(run_step(trig, across, 2, 0), "PREpb on subchannel 1 then ACT on subchannel 0 did not fire");
}

static void test_occurrences(void)
{
  pd_trig_t *trig = fresh();
  pd_trig_record_t record;
  cmd_t three[] = {{0, 0, CMD_ACT, 1, 0}, {1, 0, CMD_ACT, 1, 0}, {0, 2, CMD_ACT, 1, 0}, {0, 4, CMD_RD, 1, 0}};

  comparator(trig, 3, CMD_ACT, -1);
  branch(trig, 0, 0, 1u << 3, COND_COMPARATOR, 3, ACT_FIRE | 0);
  arm(trig);
  CHECK(!run_step(trig, three, 2, 0), "count of three reached after two ACTs");
  CHECK(run_step(trig, three, 3, 0), "count of three not reached within one clock");
  pd_trig_record_out(trig, &record);
  /* two counted in the first step, so the first ACT of the second reaches three */
  CHECK(record.ts == 1000 + 8 + 0 && record.where == 0, "fired at ts %llu where %d, expected the first ACT",
        (unsigned long long)record.ts, record.where);
  CHECK(pd_trig_fires(trig) == 1, "fires %llu", (unsigned long long)pd_trig_fires(trig));
}

static void test_timeout(void)
{
  pd_trig_t *trig = fresh();
  pd_trig_record_t record;
  cmd_t act[] = {{0, 5, CMD_ACT, 0, 0}};

  comparator(trig, 1, CMD_ACT, 0);
  branch(trig, 0, 0, 1u << 1, COND_COMPARATOR, 0, 1);
  pd_trig_write(trig, state_reg(0, 0x20), 4);
  pd_trig_write(trig, state_reg(0, 0x24), ACT_FIRE | 3);
  pd_trig_write(trig, state_reg(1, 0x20), 6);
  pd_trig_write(trig, state_reg(1, 0x24), ACT_FIRE | 0);
  arm(trig);
  /* the arming step counts: the fourth armed step times out */
  CHECK(idle_steps(trig, 3) == 0, "timeout before its count");
  CHECK(run_step(trig, NULL, 0, 0), "timeout of 4 not taken at the fourth step");
  pd_trig_record_out(trig, &record);
  CHECK(record.branch == 2 && record.where == 0x80 && record.state == 0 && record.target == 3 &&
          record.ts == 1000 + 8 * 3 + 7,
        "timeout record branch %d where 0x%x state %d target %d ts %llu", record.branch, record.where, record.state,
        record.target, (unsigned long long)record.ts);

  /* a state entered by a record: that step does not count */
  trig = fresh();
  comparator(trig, 1, CMD_ACT, 0);
  branch(trig, 0, 0, 1u << 1, COND_COMPARATOR, 0, 1);
  pd_trig_write(trig, state_reg(1, 0x20), 6);
  pd_trig_write(trig, state_reg(1, 0x24), ACT_FIRE | 0);
  arm(trig);
  run_step(trig, act, 1, 0);
  CHECK(idle_steps(trig, 5) == 0, "timeout of 6 early");
  CHECK(run_step(trig, NULL, 0, 0), "timeout of 6 not taken at the sixth full step");
}

/* a branch that reaches its count in the step whose clock slot brings the timeout to its length */
static void test_branch_meets_timeout(void)
{
  cmd_t act[] = {{0, 5, CMD_ACT, 0, 0}};
  for (int clock_condition = 0; clock_condition < 2; clock_condition++) {
    pd_trig_t *trig = fresh();
    pd_trig_record_t record;
    comparator(trig, 1, CMD_ACT, 0);
    if (clock_condition) {
      branch(trig, 0, 0, 0, COND_EXTERNAL, 0, ACT_RECORD | 1);
    } else {
      branch(trig, 0, 0, 1u << 1, COND_COMPARATOR, 0, ACT_RECORD | 1);
    }
    pd_trig_write(trig, state_reg(0, 0x20), 4);
    pd_trig_write(trig, state_reg(0, 0x24), ACT_FIRE | 2);
    arm(trig);
    CHECK(idle_steps(trig, 3) == 0, "timeout before its count");
    CHECK(!run_step(trig, clock_condition ? NULL : act, clock_condition ? 0 : 1, clock_condition),
          "timeout taken with a branch in the same step");
    CHECK(pd_trig_record_out(trig, &record) && record.branch == 0 && record.source == 2 && record.target == 1 &&
            pd_trig_state(trig) == 1,
          "branch %d source %d target %d state %d, expected branch 0 to state 1", record.branch, record.source,
          record.target, pd_trig_state(trig));
  }
}

static void test_both_branches(void)
{
  pd_trig_t *trig = fresh();
  pd_trig_record_t record;
  cmd_t act[] = {{0, 1, CMD_ACT, 0, 0}};

  comparator(trig, 0, CMD_ACT, -1);
  branch(trig, 0, 0, 1, COND_COMPARATOR, 0, ACT_FIRE | 5);
  branch(trig, 0, 1, 1, COND_COMPARATOR, 0, ACT_FIRE | 6);
  arm(trig);
  CHECK(run_step(trig, act, 1, 0), "both branches true did not fire");
  pd_trig_record_out(trig, &record);
  CHECK(record.branch == 0 && record.target == 5 && pd_trig_state(trig) == 5, "branch %d target %d taken",
        record.branch, record.target);
}

static void test_counter(void)
{
  pd_trig_t *trig = fresh();
  cmd_t act[] = {{0, 1, CMD_ACT, 0, 0}};
  int fired_at = -1;

  comparator(trig, 0, CMD_ACT, -1);
  pd_trig_write(trig, PD_TRIG_COUNTER_CFG0, 0x100);
  pd_trig_write(trig, PD_TRIG_COUNTER_THRESHOLD, 4);
  branch(trig, 0, 0, 1, COND_COMPARATOR, 0, (1u << 8) | 1);
  branch(trig, 1, 0, 0, COND_COUNTER | (0u << 8), 0, ACT_FIRE | 2);
  arm(trig);
  run_step(trig, act, 1, 0);
  /* counted at the end of the start step: 4 after step s + 3, seen from step s + 10 */
  for (int i = 1; i <= 12 && fired_at < 0; i++) {
    if (run_step(trig, NULL, 0, 0)) {
      fired_at = i;
    }
  }
  CHECK(fired_at == 10, "counter threshold fired %d steps after the start, expected 10", fired_at);

  /* record mode counts records after the starting one */
  trig = fresh();
  comparator(trig, 0, CMD_ACT, -1);
  pd_trig_write(trig, PD_TRIG_COUNTER_CFG0 + 4, 0);
  branch(trig, 0, 0, 1, COND_COMPARATOR, 0, (1u << 9) | 1);
  arm(trig);
  {
    cmd_t acts[] = {{0, 0, CMD_ACT, 0, 0}, {0, 2, CMD_ACT, 0, 0}, {1, 4, CMD_ACT, 0, 0}};
    run_step(trig, acts, 3, 0);
  }
  CHECK(pd_trig_counter(trig, 1) == 2, "record counter %u, expected 2", pd_trig_counter(trig, 1));
}

/* arming clears the counters, and the counter factor of the first seven armed steps sees zero rather than the
   counts from before the arming */
static void test_counter_lag_at_arming(void)
{
  pd_trig_t *trig = fresh();
  uint32_t value;
  int fired[8];

  pd_trig_write(trig, PD_TRIG_COUNTER_CFG0, 0x100);
  pd_trig_write(trig, PD_TRIG_COUNTER_THRESHOLD, 5);
  branch(trig, 0, 0, 0, COND_EXTERNAL, 0, 0x100);
  arm(trig);
  run_step(trig, NULL, 0, 1);
  idle_steps(trig, 9);
  CHECK(pd_trig_counter(trig, 0) == 10, "clock counter %u after ten steps, expected 10", pd_trig_counter(trig, 0));
  pd_trig_write(trig, PD_TRIG_SEQ_CTRL, 0);
  idle_steps(trig, 4);
  CHECK(pd_trig_counter(trig, 0) == 10, "clock counter %u changed while disarmed", pd_trig_counter(trig, 0));

  branch(trig, 0, 0, 0, COND_COUNTER | (0u << 8), 0, ACT_FIRE | 0);
  arm(trig);
  pd_trig_read(trig, PD_TRIG_COUNTER0, &value);
  CHECK(value == 0, "COUNTER0 %u after arming, expected 0", value);
  for (int i = 0; i < 8; i++) {
    fired[i] = run_step(trig, NULL, 0, 0);
  }
  CHECK(!fired[0] && !fired[1] && !fired[2] && !fired[3] && !fired[4] && !fired[5] && !fired[6] && !fired[7],
        "counter factor fired in armed steps %d%d%d%d%d%d%d%d, expected none", fired[0], fired[1], fired[2],
        fired[3], fired[4], fired[5], fired[6], fired[7]);
}

static void test_records_lost(void)
{
  pd_trig_t *trig = fresh();
  pd_trig_record_t record;
  cmd_t acts[] = {{0, 0, CMD_ACT, 0, 0}, {0, 2, CMD_ACT, 0, 0}, {0, 4, CMD_ACT, 0, 0}};

  comparator(trig, 0, CMD_ACT, -1);
  branch(trig, 0, 0, 1, COND_COMPARATOR, 0, ACT_RECORD | 1);
  branch(trig, 1, 0, 1, COND_COMPARATOR, 0, ACT_FIRE | 0);
  arm(trig);
  CHECK(run_step(trig, acts, 3, 0), "no fire");
  pd_trig_record_out(trig, &record);
  CHECK(record.source == 1 && record.state == 1 && record.target == 0, "record source %d state %d target %d",
        record.source, record.state, record.target);
  CHECK(pd_trig_records_lost(trig) == 2, "records lost %llu, expected 2",
        (unsigned long long)pd_trig_records_lost(trig));
  CHECK(pd_trig_state(trig) == 1, "state %d after record, fire to 0, record", pd_trig_state(trig));
}

/* a target beyond the build's states enters state 0 and is reported as entered */
static void test_target_range(void)
{
  pd_trig_t *trig = pd_trig_create(4, 4);
  pd_trig_record_t record;
  cmd_t act[] = {{0, 0, CMD_ACT, 0, 0}};
  step_number = 0;
  comparator(trig, 0, CMD_ACT, -1);
  branch(trig, 0, 0, 1, COND_COMPARATOR, 0, 1);
  branch(trig, 1, 0, 1, COND_COMPARATOR, 0, ACT_FIRE | 9);
  arm(trig);
  run_step(trig, act, 1, 0);
  CHECK(run_step(trig, act, 1, 0), "branch to state 9 of 4 did not fire");
  pd_trig_record_out(trig, &record);
  CHECK(record.target == 0 && pd_trig_state(trig) == 0, "target %d state %d, expected 0", record.target,
        pd_trig_state(trig));
  CHECK(!pd_trig_write(trig, PD_TRIG_COMPARATOR0 + 32 * 4, 1), "comparator 4 of 4 exists");
  pd_trig_destroy(trig);
}

static void test_violation_external_cross(void)
{
  pd_trig_t *trig = fresh();
  cmd_t rd[] = {{1, 3, CMD_RD, 0, 1ull << 19}};
  cmd_t pair[] = {{0, 3, CMD_ACT, 0, 0}, {1, 6, CMD_PREPB, 0, 0}};

  pd_trig_write(trig, PD_TRIG_VIOL_SEL0 + 8, 1u << 19);
  branch(trig, 0, 0, 0, COND_VIOLATION | (1u << 2), 0, ACT_FIRE | 1);
  branch(trig, 1, 0, 0, COND_EXTERNAL, 0, ACT_FIRE | 2);
  comparator(trig, 0, CMD_ACT, -1);
  comparator(trig, 1, CMD_PREPB, -1);
  pd_trig_write(trig, PD_TRIG_CROSS0 + 4, 0x0100);
  branch(trig, 2, 0, 0, COND_CROSS | (1u << 5), 0, ACT_FIRE | 3);
  arm(trig);
  CHECK(run_step(trig, rd, 1, 0), "violation of the selected rule did not fire");
  CHECK(!run_step(trig, NULL, 0, 0), "external factor held with trig_i low");
  CHECK(run_step(trig, NULL, 0, 1), "external factor did not fire on trig_i");
  CHECK(run_step(trig, pair, 2, 0), "cross term did not hold with the PREpb after the ACT");
  CHECK(pd_trig_state(trig) == 3, "state %d after the cross term", pd_trig_state(trig));
}

/* four violations of one subchannel in one step: the third fires, the fourth records and is lost */
static void test_violation_burst(void)
{
  pd_trig_t *trig = fresh();
  pd_trig_record_t record;
  uint64_t rcd = 1ull << 19;
  cmd_t burst[] = {{0, 0, CMD_PREPB, 1, 0}, {0, 1, CMD_RD, 0, rcd}, {0, 3, CMD_RD, 0, rcd},
                   {0, 5, CMD_RD, 0, rcd},    {0, 7, CMD_RD, 0, rcd}};

  pd_trig_write(trig, PD_TRIG_VIOL_SEL0, 1u << 19);
  branch(trig, 0, 0, 0, COND_VIOLATION, 3, ACT_FIRE | 1);
  branch(trig, 1, 0, 0, COND_VIOLATION, 0, ACT_RECORD | 2);
  arm(trig);
  CHECK(run_step(trig, burst, 5, 0), "third violation of the step did not fire");
  pd_trig_record_out(trig, &record);
  CHECK(record.source == 1 && record.state == 0 && record.ts == 1000 + 5,
        "record source %d state %d ts %llu, expected the fire at the RD of phase 5", record.source, record.state,
        (unsigned long long)record.ts);
  CHECK(pd_trig_state(trig) == 2, "state %d, expected 2 after the fourth violation", pd_trig_state(trig));
  CHECK(pd_trig_records_lost(trig) == 1, "records lost %llu, expected 1",
        (unsigned long long)pd_trig_records_lost(trig));
}

static void test_programming_while_armed(void)
{
  pd_trig_t *trig = fresh();
  uint32_t value;
  arm(trig);
  pd_trig_write(trig, state_reg(0, 0x20), 9);
  pd_trig_read(trig, state_reg(0, 0x20), &value);
  CHECK(value == 0, "write while armed took effect");
  pd_trig_read(trig, PD_TRIG_SEQ_STATUS, &value);
  CHECK(value == 0x30, "SEQ_STATUS 0x%x, expected armed and ignored", value);
  CHECK(!pd_trig_write(trig, state_reg(16, 0), 1), "state 16 exists");
}

/* A subchannel's leftover of a tap clock is taken a step later, behind a record of another subchannel with a
   later internal time. Its trigger record keeps its own time and timestamp and is keyed at the one before. */
static void test_record_key(void)
{
  pd_trig_t *trig = fresh();
  pd_trig_record_t record;
  uint64_t tap;

  comparator(trig, 0, CMD_PREPB, 0);
  comparator(trig, 1, CMD_ACT, 0);
  branch(trig, 0, 0, 1u << 0, COND_COMPARATOR, 0, ACT_RECORD | 1);
  branch(trig, 1, 0, 1u << 1, COND_COMPARATOR, 0, ACT_FIRE | 0);
  arm(trig);

  tap = step_number;
  pd_trig_step_begin(trig, tap + 2, 0, 8 * tap + 7, 1000 + 8 * tap + 7);
  pd_trig_command(trig, 1, CMD_PREPB, 0, 0, 0, 0, 0, 8 * tap + 6, 1000 + 8 * tap + 6, 0);
  pd_trig_step_end(trig);
  CHECK(pd_trig_record_out(trig, &record) && record.itime == 8 * tap + 6 && record.key == 8 * tap + 6,
        "first record itime %llu key %llu", (unsigned long long)record.itime, (unsigned long long)record.key);

  pd_trig_step_begin(trig, tap + 3, 0, 8 * tap + 15, 1000 + 8 * tap + 15);
  pd_trig_command(trig, 0, CMD_ACT, 0, 0, 0, 0, 0, 8 * tap + 5, 1000 + 8 * tap + 5, 0);
  pd_trig_step_end(trig);
  CHECK(pd_trig_fired(trig), "the leftover ACT did not fire");
  CHECK(pd_trig_record_out(trig, &record) && record.itime == 8 * tap + 5 && record.ts == 1000 + 8 * tap + 5 &&
          record.key == 8 * tap + 6,
        "leftover record itime %llu ts %llu key %llu", (unsigned long long)record.itime,
        (unsigned long long)record.ts, (unsigned long long)record.key);
  step_number += 2;

  /* a later record takes its own time again */
  pd_trig_step_begin(trig, step_number + 2, 0, 8 * step_number + 7, 1000 + 8 * step_number + 7);
  pd_trig_command(trig, 1, CMD_PREPB, 0, 0, 0, 0, 0, 8 * step_number + 1, 1000 + 8 * step_number + 1, 0);
  pd_trig_step_end(trig);
  CHECK(pd_trig_record_out(trig, &record) && record.key == record.itime, "later record itime %llu key %llu",
        (unsigned long long)record.itime, (unsigned long long)record.key);
}

int main(void)
{
  test_two_step_one_clock();
  test_occurrences();
  test_timeout();
  test_branch_meets_timeout();
  test_both_branches();
  test_counter();
  test_counter_lag_at_arming();
  test_records_lost();
  test_violation_external_cross();
  test_violation_burst();
  test_target_range();
  test_programming_while_armed();
  test_record_key();
  printf("%d checks, %d failures\n", checks, failures);
  return failures != 0;
}
