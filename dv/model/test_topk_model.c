#include "pd_topk_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "test_check.h"

static uint64_t rng_state = 1;

static uint32_t rng(void)
{
  rng_state = rng_state * 6364136223846793005ull + 1442695040888963407ull;
  return (uint32_t)(rng_state >> 33);
}

static int cmp_pairs(const void *a, const void *b)
{
  return pd_topk_pair_cmp(a, b);
}

/* independent reference: sort everything, drop repeats, keep k */
static int brute_topk(const pd_topk_pair_t *pairs, int count, int k, pd_topk_pair_t *out)
{
  pd_topk_pair_t *sorted = malloc((size_t)(count ? count : 1) * sizeof(*sorted));
  int kept = 0;
  memcpy(sorted, pairs, (size_t)count * sizeof(*sorted));
  qsort(sorted, (size_t)count, sizeof(*sorted), cmp_pairs);
  for (int i = 0; i < count && kept < k; i++) {
    if (kept == 0 || pd_topk_pair_cmp(&out[kept - 1], &sorted[i]) != 0) {
      out[kept++] = sorted[i];
    }
  }
  free(sorted);
  return kept;
}

/* freeze and run clocks with no input until the report is ready */
static int settle_frozen(pd_topk_buffer_t *buffer, int limit)
{
  pd_topk_pair_t none = {0, 0};
  int clocks = 0;
  pd_topk_buffer_clock(buffer, 0, none, 1, 0);
  while (!pd_topk_buffer_ready(buffer) && clocks < limit) {
    pd_topk_buffer_clock(buffer, 0, none, 0, 0);
    clocks++;
  }
  return pd_topk_buffer_ready(buffer);
}

static int report_equals(const pd_topk_buffer_t *buffer, const pd_topk_pair_t *expect, int count)
{
  if (pd_topk_buffer_count(buffer) != count) {
    return 0;
  }
  for (int i = 0; i < count; i++) {
    pd_topk_pair_t got = pd_topk_buffer_get(buffer, i);
    if (pd_topk_pair_cmp(&got, &expect[i]) != 0) {
      return 0;
    }
  }
  return 1;
}

/* nine pairs of the thesis' illustrated example */
static void test_nine_pairs(void)
{
  static const pd_topk_pair_t pairs[] = {
    {593, 0xFF01}, {989, 0xFF02}, {54, 0xFF03}, {625, 0xFF04}, {995, 0xFF05},
    {5, 0xFF06},   {999, 0xFF07}, {100, 0xFF08}, {4, 0xFF09},
  };
  static const uint64_t tags[] = {0xFF09, 0xFF06, 0xFF03, 0xFF08};
  pd_topk_buffer_t *buffer = pd_topk_buffer_create(4, 2);

  for (int i = 0; i < 9; i++) {
    pd_topk_buffer_clock(buffer, 1, pairs[i], 0, 0);
  }
  CHECK(settle_frozen(buffer, 100), "nine pairs: no freeze");
  CHECK(pd_topk_buffer_count(buffer) == 4, "nine pairs: %d entries", pd_topk_buffer_count(buffer));
  for (int i = 0; i < 4; i++) {
    pd_topk_pair_t got = pd_topk_buffer_get(buffer, i);
    CHECK(got.tag == tags[i], "nine pairs: entry %d tag 0x%llX, expected 0x%llX", i, (unsigned long long)got.tag,
          (unsigned long long)tags[i]);
  }
  CHECK(!pd_topk_buffer_inexact(buffer), "nine pairs: flagged inexact");
  CHECK(pd_topk_buffer_path_count(buffer, PD_TOPK_VICTIM) == 2, "nine pairs: %llu victims, expected 2",
        (unsigned long long)pd_topk_buffer_path_count(buffer, PD_TOPK_VICTIM));
  CHECK(pd_topk_buffer_path_count(buffer, PD_TOPK_DISCARDED) == 1, "nine pairs: expected one discard");
  printf("nine pairs: tags");
  for (int i = 0; i < pd_topk_buffer_count(buffer); i++) {
    printf(" 0x%llX", (unsigned long long)pd_topk_buffer_get(buffer, i).tag);
  }
  printf("\n");
  pd_topk_buffer_destroy(buffer);
}

static void test_best_case(void)
{
  const int total = 100000;
  pd_topk_buffer_t *buffer = pd_topk_buffer_create(32, 8);
  pd_topk_pair_t expect[32];

  for (int i = 0; i < total; i++) {
    pd_topk_pair_t pair = {i, (uint64_t)i};
    pd_topk_buffer_clock(buffer, 1, pair, 0, 0);
  }
  CHECK(settle_frozen(buffer, 100), "best case: no freeze");
  for (int i = 0; i < 32; i++) {
    expect[i].value = i;
    expect[i].tag = (uint64_t)i;
  }
  CHECK(report_equals(buffer, expect, 32), "best case: report is not 0 to 31");
  CHECK(pd_topk_buffer_path_count(buffer, PD_TOPK_VICTIM) == 0, "best case: %llu victims",
        (unsigned long long)pd_topk_buffer_path_count(buffer, PD_TOPK_VICTIM));
  CHECK(pd_topk_buffer_busy(buffer) == 0, "best case: %llu busy", (unsigned long long)pd_topk_buffer_busy(buffer));
  printf("best case, k = 32, victim banks of 8, %d pairs: %llu inexact events\n", total,
         (unsigned long long)pd_topk_buffer_busy(buffer));
  pd_topk_buffer_destroy(buffer);
}

static void test_worst_case(int k, int victim, int total)
{
  pd_topk_buffer_t *buffer = pd_topk_buffer_create(k, victim);
  pd_topk_pair_t *pairs = malloc((size_t)total * sizeof(*pairs));
  pd_topk_pair_t expect[PD_TOPK_MAX_K];
  int expect_count;

  for (int i = 0; i < total; i++) {
    pairs[i].value = i == 0 ? 0 : 2000000000 - (i - 1);
    pairs[i].tag = (uint64_t)i;
    pd_topk_buffer_clock(buffer, 1, pairs[i], 0, 0);
  }
  CHECK(settle_frozen(buffer, 1000), "worst case: no freeze");
  expect_count = brute_topk(pairs, total, k, expect);
  CHECK(pd_topk_buffer_path_count(buffer, PD_TOPK_VICTIM) + pd_topk_buffer_busy(buffer) == (uint64_t)total - 2,
        "worst case: every pair after the second should miss the fast path");
  CHECK(pd_topk_buffer_busy(buffer) == 0, "worst case k = %d, victim %d: %llu inexact events, target 0", k, victim,
        (unsigned long long)pd_topk_buffer_busy(buffer));
  if (!pd_topk_buffer_inexact(buffer)) {
    CHECK(report_equals(buffer, expect, expect_count), "worst case: report differs from the exact top-k");
  }
  printf("worst case, k = %d, victim banks of %d, %d pairs: %llu inexact events\n", k, victim, total,
         (unsigned long long)pd_topk_buffer_busy(buffer));
  free(pairs);
  pd_topk_buffer_destroy(buffer);
}

static void test_equal_pairs(void)
{
  pd_topk_buffer_t *buffer = pd_topk_buffer_create(4, 2);
  pd_topk_pair_t pairs[64];
  pd_topk_pair_t expect[4];
  int count = 0;

  for (int round = 0; round < 8; round++) {
    for (int i = 0; i < 8; i++) {
      pd_topk_pair_t pair = {10 * (i % 3), (uint64_t)(i % 2)};
      pairs[count++] = pair;
      pd_topk_buffer_clock(buffer, 1, pair, 0, 0);
      pd_topk_buffer_clock(buffer, 0, pair, 0, 0);
    }
  }
  CHECK(settle_frozen(buffer, 100), "equal pairs: no freeze");
  brute_topk(pairs, count, 4, expect);
  CHECK(!pd_topk_buffer_inexact(buffer), "equal pairs: flagged inexact");
  CHECK(report_equals(buffer, expect, 4), "equal pairs: report differs from the exact top-k");
  for (int i = 1; i < pd_topk_buffer_count(buffer); i++) {
    pd_topk_pair_t a = pd_topk_buffer_get(buffer, i - 1);
    pd_topk_pair_t b = pd_topk_buffer_get(buffer, i);
    CHECK(pd_topk_pair_cmp(&a, &b) < 0, "equal pairs: entries %d and %d not strictly ordered", i - 1, i);
  }
  pd_topk_buffer_destroy(buffer);
}

static void test_freeze_clear(void)
{
  pd_topk_buffer_t *buffer = pd_topk_buffer_create(8, 4);
  pd_topk_pair_t pairs[400];
  pd_topk_pair_t expect[8];
  pd_topk_pair_t none = {0, 0};
  int count = 0;

  rng_state = 7;
  for (int i = 0; i < 200; i++) {
    pairs[count].value = (int64_t)(rng() % 1000) - 500;
    pairs[count].tag = rng() % 16;
    pd_topk_buffer_clock(buffer, 1, pairs[count], i == 199, 0);
    count++;
  }
  while (!pd_topk_buffer_ready(buffer)) {
    pd_topk_buffer_clock(buffer, 0, none, 0, 0);
  }
  brute_topk(pairs, count, 8, expect);
  if (!pd_topk_buffer_inexact(buffer)) {
    CHECK(report_equals(buffer, expect, 8), "freeze: report differs from the exact top-k");
  }

  /* a pair while frozen flags every later report */
  pd_topk_buffer_clock(buffer, 1, pairs[0], 0, 0);
  CHECK(pd_topk_buffer_missed(buffer) == 1, "freeze: missed %llu", (unsigned long long)pd_topk_buffer_missed(buffer));
  CHECK(pd_topk_buffer_inexact(buffer), "freeze: a missed pair did not flag the report");
  CHECK(report_equals(buffer, expect, 8) || pd_topk_buffer_busy(buffer) > 0, "freeze: store moved while frozen");

  /* clear starts over */
  pd_topk_buffer_clear(buffer);
  CHECK(!pd_topk_buffer_inexact(buffer) && pd_topk_buffer_count(buffer) == 0, "clear: state left over");
  count = 0;
  for (int i = 0; i < 50; i++) {
    pairs[count].value = 1000 - i;
    pairs[count].tag = 3;
    pd_topk_buffer_clock(buffer, 1, pairs[count], 0, 0);
    pd_topk_buffer_clock(buffer, 0, none, 0, 0);
    count++;
  }
  CHECK(settle_frozen(buffer, 100), "clear: no freeze");
  brute_topk(pairs, count, 8, expect);
  CHECK(!pd_topk_buffer_inexact(buffer), "clear: flagged inexact");
  CHECK(report_equals(buffer, expect, 8), "clear: report differs from the exact top-k");
  pd_topk_buffer_destroy(buffer);
}

/* requests meeting a pair in one clock */
static void test_meetings(void)
{
  pd_topk_buffer_t *buffer = pd_topk_buffer_create(4, 2);
  pd_topk_pair_t none = {0, 0};
  pd_topk_pair_t first = {7, 1};
  pd_topk_pair_t second = {3, 2};

  /* a pair with a clear is discarded uncounted */
  pd_topk_buffer_clock(buffer, 1, first, 0, 0);
  CHECK(pd_topk_buffer_clock(buffer, 1, second, 0, 1) == PD_TOPK_CLEARED, "clear: pair not discarded");
  CHECK(pd_topk_buffer_count(buffer) == 0 && pd_topk_buffer_pairs(buffer) == 0, "clear: store or count left over");

  /* a pair with a freeze is judged, the next one is missed */
  pd_topk_buffer_clock(buffer, 1, first, 1, 0);
  CHECK(pd_topk_buffer_frozen(buffer) && pd_topk_buffer_count(buffer) == 1, "freeze: pair of the request clock lost");
  CHECK(pd_topk_buffer_ready(buffer), "freeze: not ready with both banks empty");
  CHECK(pd_topk_buffer_clock(buffer, 1, second, 0, 0) == PD_TOPK_MISSED, "freeze: pair while frozen not missed");
  CHECK(pd_topk_buffer_missed_pulse(buffer) && pd_topk_buffer_inexact(buffer), "freeze: missed pair not flagged");
  pd_topk_buffer_clock(buffer, 0, none, 0, 0);
  CHECK(!pd_topk_buffer_missed_pulse(buffer) && pd_topk_buffer_inexact(buffer), "freeze: pulse or flag wrong");

  /* freeze and clear together: the clear wins */
  pd_topk_buffer_clock(buffer, 0, none, 1, 1);
  CHECK(!pd_topk_buffer_frozen(buffer) && !pd_topk_buffer_inexact(buffer), "freeze with clear: not cleared");
  CHECK(pd_topk_buffer_clock(buffer, 1, first, 0, 0) == PD_TOPK_PLACED, "freeze with clear: pair not taken");
  CHECK(pd_topk_buffer_clock(buffer, 1, first, 0, 0) == PD_TOPK_DROPPED, "equal to an end: not dropped");
  pd_topk_buffer_destroy(buffer);
}

/* random streams, some sparse and some at one pair per clock */
static void test_random(int k, int victim, int total, int density, int span, uint64_t seed)
{
  pd_topk_buffer_t *buffer = pd_topk_buffer_create(k, victim);
  pd_topk_exact_t *exact = pd_topk_exact_create(k);
  pd_topk_pair_t *pairs = malloc((size_t)total * sizeof(*pairs));
  pd_topk_pair_t expect[PD_TOPK_MAX_K];
  pd_topk_pair_t none = {0, 0};
  uint64_t busy_paths = 0;
  int expect_count;
  int count = 0;

  rng_state = seed;
  while (count < total) {
    if ((int)(rng() % 100) < density) {
      pairs[count].value = (int64_t)(rng() % (uint32_t)span) - span / 2;
      pairs[count].tag = rng() % 64;
      if (pd_topk_buffer_clock(buffer, 1, pairs[count], 0, 0) == PD_TOPK_BUSY) {
        busy_paths++;
      }
      pd_topk_exact_add(exact, pairs[count]);
      count++;
    } else {
      pd_topk_buffer_clock(buffer, 0, none, 0, 0);
    }
  }
  CHECK(settle_frozen(buffer, 1000), "random: no freeze");
  expect_count = brute_topk(pairs, total, k, expect);

  CHECK(pd_topk_exact_count(exact) == expect_count, "random: exact model holds %d, expected %d",
        pd_topk_exact_count(exact), expect_count);
  for (int i = 0; i < expect_count; i++) {
    pd_topk_pair_t got = pd_topk_exact_get(exact, i);
    CHECK(pd_topk_pair_cmp(&got, &expect[i]) == 0, "random: exact model entry %d differs", i);
  }
  CHECK(pd_topk_buffer_busy(buffer) == busy_paths, "random: busy count %llu, busy pairs %llu",
        (unsigned long long)pd_topk_buffer_busy(buffer), (unsigned long long)busy_paths);
  CHECK(pd_topk_buffer_inexact(buffer) == (busy_paths > 0), "random: inexact flag does not follow the busy pairs");
  if (!pd_topk_buffer_inexact(buffer)) {
    CHECK(report_equals(buffer, expect, expect_count), "random k = %d victim %d seed %llu: report differs", k,
          victim, (unsigned long long)seed);
  } else {
    for (int i = 1; i < pd_topk_buffer_count(buffer); i++) {
      pd_topk_pair_t a = pd_topk_buffer_get(buffer, i - 1);
      pd_topk_pair_t b = pd_topk_buffer_get(buffer, i);
      CHECK(pd_topk_pair_cmp(&a, &b) < 0, "random: flagged report out of order at %d", i);
    }
  }
  printf("random k = %d, victim %d, %d pairs, density %d%%, seed %llu: %llu busy\n", k, victim, total, density,
         (unsigned long long)seed, (unsigned long long)busy_paths);
  free(pairs);
  pd_topk_exact_destroy(exact);
  pd_topk_buffer_destroy(buffer);
}

int main(void)
{
  test_nine_pairs();
  test_best_case();
  test_worst_case(32, 8, 100000);
  test_worst_case(4, 2, 1000);
  test_worst_case(64, 8, 10000);
  test_equal_pairs();
  test_freeze_clear();
  test_meetings();
  for (uint64_t seed = 1; seed <= 20; seed++) {
    test_random(4, 2, 2000, 30, 100, seed);
    test_random(32, 8, 5000, 100, 1000000, seed);
    test_random(64, 8, 5000, 60, 200, seed);
  }
  printf("%d checks, %d failures\n", checks, failures);
  return failures != 0;
}
