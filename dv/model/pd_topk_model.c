#include "pd_topk_model.h"

#include <stdlib.h>
#include <string.h>

int pd_topk_pair_cmp(const pd_topk_pair_t *a, const pd_topk_pair_t *b)
{
  if (a->value != b->value) {
    return a->value < b->value ? -1 : 1;
  }
  if (a->tag != b->tag) {
    return a->tag < b->tag ? -1 : 1;
  }
  return 0;
}

/* sorted list of at most k distinct pairs */

typedef struct {
  int k;
  int count;
  pd_topk_pair_t entry[PD_TOPK_MAX_K + 1];
} sorted_t;

static void sorted_clear(sorted_t *list, int k)
{
  memset(list, 0, sizeof(*list));
  list->k = k;
}

/* returns 1 when the pair was kept */
static int sorted_insert(sorted_t *list, pd_topk_pair_t pair)
{
  int low = 0;
  int high = list->count;
  while (low < high) {
    int middle = (low + high) / 2;
    int order = pd_topk_pair_cmp(&list->entry[middle], &pair);
    if (order == 0) {
      return 0;
    }
    if (order < 0) {
      low = middle + 1;
    } else {
      high = middle;
    }
  }
  if (low >= list->k) {
    return 0;
  }
  memmove(&list->entry[low + 1], &list->entry[low], (size_t)(list->count - low) * sizeof(pair));
  list->entry[low] = pair;
  if (list->count < list->k) {
    list->count++;
  }
  return 1;
}

/* exact top-k */

struct pd_topk_exact {
  sorted_t list;
};

pd_topk_exact_t *pd_topk_exact_create(int k)
{
  pd_topk_exact_t *exact;
  if (k < 1 || k > PD_TOPK_MAX_K) {
    return NULL;
  }
  exact = calloc(1, sizeof(*exact));
  if (exact) {
    sorted_clear(&exact->list, k);
  }
  return exact;
}

void pd_topk_exact_destroy(pd_topk_exact_t *exact)
{
  free(exact);
}

void pd_topk_exact_clear(pd_topk_exact_t *exact)
{
  sorted_clear(&exact->list, exact->list.k);
}

void pd_topk_exact_add(pd_topk_exact_t *exact, pd_topk_pair_t pair)
{
  sorted_insert(&exact->list, pair);
}

int pd_topk_exact_count(const pd_topk_exact_t *exact)
{
  return exact->list.count;
}

pd_topk_pair_t pd_topk_exact_get(const pd_topk_exact_t *exact, int index)
{
  pd_topk_pair_t none = {0, 0};
  if (index < 0 || index >= exact->list.count) {
    return none;
  }
  return exact->list.entry[index];
}

/* ordered buffer */

typedef struct {
  int count;
  int next;
  pd_topk_pair_t entry[PD_TOPK_MAX_VICTIM];
} bank_t;

struct pd_topk_buffer {
  int k;
  int victim_depth;
  sorted_t store;
  bank_t bank[2];
  int filling;
  int frozen;
  int busy_pulse;
  int missed_pulse;
  int inexact;
  uint64_t busy;
  uint64_t missed;
  uint64_t pairs;
  uint64_t path_count[PD_TOPK_CLEARED + 1];
  sorted_t exact;
};

pd_topk_buffer_t *pd_topk_buffer_create(int k, int victim_depth)
{
  pd_topk_buffer_t *buffer;
  if (k < 1 || k > PD_TOPK_MAX_K || victim_depth < 1 || victim_depth > PD_TOPK_MAX_VICTIM) {
    return NULL;
  }
  buffer = calloc(1, sizeof(*buffer));
  if (buffer) {
    buffer->k = k;
    buffer->victim_depth = victim_depth;
    pd_topk_buffer_clear(buffer);
  }
  return buffer;
}

void pd_topk_buffer_destroy(pd_topk_buffer_t *buffer)
{
  free(buffer);
}

void pd_topk_buffer_clear(pd_topk_buffer_t *buffer)
{
  sorted_clear(&buffer->store, buffer->k);
  sorted_clear(&buffer->exact, buffer->k);
  memset(buffer->bank, 0, sizeof(buffer->bank));
  buffer->filling = 0;
  buffer->frozen = 0;
  buffer->busy_pulse = 0;
  buffer->missed_pulse = 0;
  buffer->inexact = 0;
  buffer->busy = 0;
  buffer->missed = 0;
  buffer->pairs = 0;
  memset(buffer->path_count, 0, sizeof(buffer->path_count));
}

static int bank_pending(const bank_t *bank)
{
  return bank->count - bank->next;
}

static void bank_empty(bank_t *bank)
{
  bank->count = 0;
  bank->next = 0;
}

/* first matching row of the judging table, against the store at the start of the clock */
static int classify(const pd_topk_buffer_t *buffer, const sorted_t *before, pd_topk_pair_t pair)
{
  const pd_topk_pair_t *smallest;
  const pd_topk_pair_t *largest;
  if (before->count == 0) {
    return PD_TOPK_PLACED;
  }
  smallest = &before->entry[0];
  largest = &before->entry[before->count - 1];
  if (pd_topk_pair_cmp(&pair, smallest) == 0 || pd_topk_pair_cmp(&pair, largest) == 0) {
    return PD_TOPK_DROPPED;
  }
  if (before->count == buffer->k && pd_topk_pair_cmp(&pair, largest) > 0) {
    return PD_TOPK_DISCARDED;
  }
  if (pd_topk_pair_cmp(&pair, smallest) < 0) {
    return PD_TOPK_PREPENDED;
  }
  if (pd_topk_pair_cmp(&pair, largest) > 0) {
    return PD_TOPK_APPENDED;
  }
  return PD_TOPK_VICTIM;
}

int pd_topk_buffer_clock(pd_topk_buffer_t *buffer, int valid, pd_topk_pair_t pair, int freeze, int clear)
{
  sorted_t before = buffer->store;
  bank_t *fill = &buffer->bank[buffer->filling];
  bank_t *drain = &buffer->bank[!buffer->filling];
  int path = PD_TOPK_NONE;

  buffer->busy_pulse = 0;
  buffer->missed_pulse = 0;
  if (clear) {
    pd_topk_buffer_clear(buffer);
    return valid ? PD_TOPK_CLEARED : PD_TOPK_NONE;
  }

  /* input */
  if (valid) {
    if (buffer->frozen) {
      path = PD_TOPK_MISSED;
      buffer->missed++;
      buffer->missed_pulse = 1;
      buffer->inexact = 1;
    } else {
      path = classify(buffer, &before, pair);
      if (path == PD_TOPK_VICTIM && fill->count >= buffer->victim_depth) {
        path = PD_TOPK_BUSY;
        buffer->busy++;
        buffer->busy_pulse = 1;
        buffer->inexact = 1;
      } else {
        buffer->pairs++;
        sorted_insert(&buffer->exact, pair);
      }
    }
    buffer->path_count[path]++;
  }

  /* one victim insertion and the placement of the clock */
  if (bank_pending(drain) > 0) {
    sorted_insert(&buffer->store, drain->entry[drain->next++]);
    if (bank_pending(drain) == 0) {
      bank_empty(drain);
    }
  }
  if (path == PD_TOPK_PLACED || path == PD_TOPK_PREPENDED || path == PD_TOPK_APPENDED) {
    sorted_insert(&buffer->store, pair);
  }
  if (path == PD_TOPK_VICTIM) {
    fill->entry[fill->count++] = pair;
  }

  /* swap at the end of the clock, no cost */
  if (bank_pending(drain) == 0 && (fill->count == buffer->victim_depth || (buffer->frozen && fill->count > 0))) {
    buffer->filling = !buffer->filling;
  }
  if (freeze) {
    buffer->frozen = 1;
  }
  return path;
}

int pd_topk_buffer_frozen(const pd_topk_buffer_t *buffer)
{
  return buffer->frozen;
}

int pd_topk_buffer_ready(const pd_topk_buffer_t *buffer)
{
  return buffer->frozen && buffer->bank[0].count == 0 && buffer->bank[1].count == 0;
}

int pd_topk_buffer_busy_pulse(const pd_topk_buffer_t *buffer)
{
  return buffer->busy_pulse;
}

int pd_topk_buffer_missed_pulse(const pd_topk_buffer_t *buffer)
{
  return buffer->missed_pulse;
}

int pd_topk_buffer_count(const pd_topk_buffer_t *buffer)
{
  return buffer->store.count;
}

pd_topk_pair_t pd_topk_buffer_get(const pd_topk_buffer_t *buffer, int index)
{
  pd_topk_pair_t none = {0, 0};
  if (index < 0 || index >= buffer->store.count) {
    return none;
  }
  return buffer->store.entry[index];
}

int pd_topk_buffer_inexact(const pd_topk_buffer_t *buffer)
{
  return buffer->inexact;
}

uint64_t pd_topk_buffer_busy(const pd_topk_buffer_t *buffer)
{
  return buffer->busy;
}

uint64_t pd_topk_buffer_missed(const pd_topk_buffer_t *buffer)
{
  return buffer->missed;
}

uint64_t pd_topk_buffer_pairs(const pd_topk_buffer_t *buffer)
{
  return buffer->pairs;
}

uint64_t pd_topk_buffer_path_count(const pd_topk_buffer_t *buffer, int path)
{
  if (path < 0 || path > PD_TOPK_CLEARED) {
    return 0;
  }
  return buffer->path_count[path];
}

int pd_topk_buffer_exact_count(const pd_topk_buffer_t *buffer)
{
  return buffer->exact.count;
}

pd_topk_pair_t pd_topk_buffer_exact_get(const pd_topk_buffer_t *buffer, int index)
{
  pd_topk_pair_t none = {0, 0};
  if (index < 0 || index >= buffer->exact.count) {
    return none;
  }
  return buffer->exact.entry[index];
}

/* DPI */

void *pd_dpi_topk_new(int k, int victim_depth)
{
  return pd_topk_buffer_create(k, victim_depth);
}

void pd_dpi_topk_free(void *buffer)
{
  pd_topk_buffer_destroy(buffer);
}

void pd_dpi_topk_clear(void *buffer)
{
  pd_topk_buffer_clear(buffer);
}

int pd_dpi_topk_clock(void *buffer, int valid, int64_t value, uint64_t tag, int freeze, int clear)
{
  pd_topk_pair_t pair = {value, tag};
  return pd_topk_buffer_clock(buffer, valid, pair, freeze, clear);
}

int pd_dpi_topk_frozen(void *buffer)
{
  return pd_topk_buffer_frozen(buffer);
}

int pd_dpi_topk_ready(void *buffer)
{
  return pd_topk_buffer_ready(buffer);
}

int pd_dpi_topk_busy_pulse(void *buffer)
{
  return pd_topk_buffer_busy_pulse(buffer);
}

int pd_dpi_topk_missed_pulse(void *buffer)
{
  return pd_topk_buffer_missed_pulse(buffer);
}

int pd_dpi_topk_count(void *buffer)
{
  return pd_topk_buffer_count(buffer);
}

void pd_dpi_topk_get(void *buffer, int index, int64_t *value, uint64_t *tag)
{
  pd_topk_pair_t pair = pd_topk_buffer_get(buffer, index);
  *value = pair.value;
  *tag = pair.tag;
}

int pd_dpi_topk_exact_count(void *buffer)
{
  return pd_topk_buffer_exact_count(buffer);
}

void pd_dpi_topk_exact_get(void *buffer, int index, int64_t *value, uint64_t *tag)
{
  pd_topk_pair_t pair = pd_topk_buffer_exact_get(buffer, index);
  *value = pair.value;
  *tag = pair.tag;
}

int pd_dpi_topk_inexact(void *buffer)
{
  return pd_topk_buffer_inexact(buffer);
}

uint64_t pd_dpi_topk_busy(void *buffer)
{
  return pd_topk_buffer_busy(buffer);
}

uint64_t pd_dpi_topk_missed(void *buffer)
{
  return pd_topk_buffer_missed(buffer);
}
