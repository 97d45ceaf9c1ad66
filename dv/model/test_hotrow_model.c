#include "pd_hotrow_model.h"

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

#define MAX_KEYS 4096

typedef struct {
  int count;
  uint32_t key[MAX_KEYS];
  uint32_t seen[MAX_KEYS];
} truth_t;

static void truth_add(truth_t *truth, uint32_t key)
{
  for (int i = 0; i < truth->count; i++) {
    if (truth->key[i] == key) {
      truth->seen[i]++;
      return;
    }
  }
  if (truth->count == MAX_KEYS) {
    printf("FAIL more than %d distinct keys\n", MAX_KEYS);
    exit(1);
  }
  truth->key[truth->count] = key;
  truth->seen[truth->count] = 1;
  truth->count++;
}

static uint32_t truth_of(const truth_t *truth, uint32_t key)
{
  for (int i = 0; i < truth->count; i++) {
    if (truth->key[i] == key) {
      return truth->seen[i];
    }
  }
  return 0;
}

/* the space-saving bounds against exact counts */
static void check_bounds(const pd_hotrow_t *table, const truth_t *truth, const char *name)
{
  uint64_t sum = 0;
  uint32_t least = pd_hotrow_min_count(table);
  int size = pd_hotrow_entries(table);

  for (int i = 0; i < size; i++) {
    pd_hotrow_entry_t entry = pd_hotrow_get(table, i);
    if (!entry.valid) {
      continue;
    }
    uint32_t actual = truth_of(truth, entry.key);
    sum += entry.count;
    CHECK(entry.count >= actual, "%s: entry %d key 0x%X counts %u, below its %u ACTs", name, i, entry.key,
          entry.count, actual);
    CHECK(entry.count - entry.error <= actual, "%s: entry %d key 0x%X count %u error %u, above its %u ACTs", name, i,
          entry.key, entry.count, entry.error, actual);
    for (int j = 0; j < i; j++) {
      pd_hotrow_entry_t other = pd_hotrow_get(table, j);
      CHECK(!other.valid || other.key != entry.key, "%s: key 0x%X in entries %d and %d", name, entry.key, j, i);
    }
  }
  CHECK(sum == pd_hotrow_acts(table), "%s: counts sum to %llu, %llu ACTs", name, (unsigned long long)sum,
        (unsigned long long)pd_hotrow_acts(table));
  for (int k = 0; k < truth->count; k++) {
    if (truth->seen[k] > least) {
      int found = 0;
      for (int i = 0; i < size; i++) {
        pd_hotrow_entry_t entry = pd_hotrow_get(table, i);
        found |= entry.valid && entry.key == truth->key[k];
      }
      CHECK(found, "%s: key 0x%X with %u ACTs, above the minimum %u, is not in the table", name, truth->key[k],
            truth->seen[k], least);
    }
  }
}

static void test_fill_order(void)
{
  pd_hotrow_t *table = pd_hotrow_create(64);
  for (int i = 0; i < 64; i++) {
    int index = pd_hotrow_act(table, pd_hotrow_key(0, 0, 0, (uint32_t)(100 + i)));
    CHECK(index == i, "fill: row %d went to entry %d", 100 + i, index);
  }
  /* a known key counts in place, a new key replaces the lowest entry of minimum count */
  CHECK(pd_hotrow_act(table, pd_hotrow_key(0, 0, 0, 105)) == 5, "fill: known key moved");
  CHECK(pd_hotrow_act(table, pd_hotrow_key(1, 0, 0, 7)) == 0, "fill: new key did not take entry 0");
  CHECK(pd_hotrow_get(table, 0).count == 2 && pd_hotrow_get(table, 0).error == 1, "fill: replaced entry %u/%u",
        pd_hotrow_get(table, 0).count, pd_hotrow_get(table, 0).error);
  CHECK(pd_hotrow_act(table, pd_hotrow_key(1, 0, 0, 8)) == 1, "fill: second new key did not take entry 1");
  pd_hotrow_destroy(table);
}

static void test_hammer(void)
{
  pd_hotrow_t *table = pd_hotrow_create(64);
  truth_t *truth = calloc(1, sizeof(*truth));
  uint32_t hammered = pd_hotrow_key(1, 3, 2, 0x2ABCD);
  rng_state = 11;
  for (int i = 0; i < 20000; i++) {
    uint32_t key = (i % 4 == 0) ? hammered : pd_hotrow_key((int)(rng() % 2), (int)(rng() % 8), (int)(rng() % 4), rng() % 30);
    truth_add(truth, key);
    pd_hotrow_act(table, key);
  }
  check_bounds(table, truth, "hammer");
  for (int i = 0; i < 64; i++) {
    pd_hotrow_entry_t entry = pd_hotrow_get(table, i);
    if (entry.valid && entry.key == hammered) {
      CHECK(entry.count == 5000 && entry.error == 0, "hammer: hammered row counts %u error %u", entry.count,
            entry.error);
    }
  }
  free(truth);
  pd_hotrow_destroy(table);
}

static void test_random(uint64_t seed, int keys)
{
  pd_hotrow_t *table = pd_hotrow_create(64);
  truth_t *truth = calloc(1, sizeof(*truth));
  char name[64];
  rng_state = seed;
  for (int i = 0; i < 5000; i++) {
    /* skewed keys: small numbers far more often */
    uint32_t draw = rng() % (uint32_t)keys;
    uint32_t key = pd_hotrow_key(0, 0, 0, (draw * draw) / (uint32_t)keys);
    truth_add(truth, key);
    pd_hotrow_act(table, key);
  }
  snprintf(name, sizeof(name), "random seed %llu", (unsigned long long)seed);
  check_bounds(table, truth, name);
  pd_hotrow_clear(table);
  CHECK(pd_hotrow_acts(table) == 0 && !pd_hotrow_get(table, 0).valid, "clear: state left over");
  free(truth);
  pd_hotrow_destroy(table);
}

int main(void)
{
  test_fill_order();
  test_hammer();
  for (uint64_t seed = 1; seed <= 20; seed++) {
    test_random(seed, 40 + 40 * (int)seed);
  }
  printf("%d checks, %d failures\n", checks, failures);
  return failures != 0;
}
