#include "pd_hotrow_model.h"

#include <stdlib.h>
#include <string.h>

struct pd_hotrow {
  int size;
  uint64_t acts;
  pd_hotrow_entry_t entry[PD_HOTROW_ENTRIES];
};

pd_hotrow_t *pd_hotrow_create(int entries)
{
  pd_hotrow_t *table;
  if (entries < 1 || entries > PD_HOTROW_ENTRIES) {
    return NULL;
  }
  table = calloc(1, sizeof(*table));
  if (table) {
    table->size = entries;
  }
  return table;
}

void pd_hotrow_destroy(pd_hotrow_t *table)
{
  free(table);
}

void pd_hotrow_clear(pd_hotrow_t *table)
{
  memset(table->entry, 0, sizeof(table->entry));
  table->acts = 0;
}

uint32_t pd_hotrow_key(int rank, int group, int bank, uint32_t row)
{
  return ((uint32_t)rank << 23) | ((uint32_t)group << 20) | ((uint32_t)bank << 18) | (row & 0x3FFFF);
}

uint32_t pd_hotrow_min_count(const pd_hotrow_t *table)
{
  uint32_t least = UINT32_MAX;
  for (int i = 0; i < table->size; i++) {
    uint32_t count = table->entry[i].valid ? table->entry[i].count : 0;
    if (count < least) {
      least = count;
    }
  }
  return least;
}

/* space saving: count a known key, else take the lowest free entry, else the lowest-index entry of minimum count */
int pd_hotrow_act(pd_hotrow_t *table, uint32_t key)
{
  int target = -1;
  uint32_t least;
  table->acts++;
  for (int i = 0; i < table->size; i++) {
    if (table->entry[i].valid && table->entry[i].key == key) {
      table->entry[i].count++;
      return i;
    }
  }
  least = pd_hotrow_min_count(table);
  for (int i = 0; i < table->size && target < 0; i++) {
    uint32_t count = table->entry[i].valid ? table->entry[i].count : 0;
    if (count == least) {
      target = i;
    }
  }
  table->entry[target].valid = 1;
  table->entry[target].key = key;
  table->entry[target].error = least;
  table->entry[target].count = least + 1;
  return target;
}

int pd_hotrow_entries(const pd_hotrow_t *table)
{
  return table->size;
}

pd_hotrow_entry_t pd_hotrow_get(const pd_hotrow_t *table, int index)
{
  pd_hotrow_entry_t none = {0, 0, 0, 0};
  if (index < 0 || index >= table->size) {
    return none;
  }
  return table->entry[index];
}

uint64_t pd_hotrow_acts(const pd_hotrow_t *table)
{
  return table->acts;
}

void *pd_dpi_hotrow_new(int entries)
{
  return pd_hotrow_create(entries);
}

void pd_dpi_hotrow_free(void *table)
{
  pd_hotrow_destroy(table);
}

void pd_dpi_hotrow_clear(void *table)
{
  pd_hotrow_clear(table);
}

int pd_dpi_hotrow_act(void *table, int key)
{
  return pd_hotrow_act(table, (uint32_t)key);
}

int pd_dpi_hotrow_get(void *table, int index, int *key, int *count, int *error)
{
  pd_hotrow_entry_t entry = pd_hotrow_get(table, index);
  *key = (int)entry.key;
  *count = (int)entry.count;
  *error = (int)entry.error;
  return entry.valid;
}
