#ifndef PD_HOTROW_MODEL_H
#define PD_HOTROW_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PD_HOTROW_ENTRIES 64

/* a row key is {rank, bank group, bank, row} as one number */
typedef struct pd_hotrow_entry {
  int valid;
  uint32_t key;
  uint32_t count;
  uint32_t error;
} pd_hotrow_entry_t;

typedef struct pd_hotrow pd_hotrow_t;

pd_hotrow_t *pd_hotrow_create(int entries);
void pd_hotrow_destroy(pd_hotrow_t *table);
void pd_hotrow_clear(pd_hotrow_t *table);
/* returns the entry index that counted the ACT */
int pd_hotrow_act(pd_hotrow_t *table, uint32_t key);
int pd_hotrow_entries(const pd_hotrow_t *table);
pd_hotrow_entry_t pd_hotrow_get(const pd_hotrow_t *table, int index);
uint32_t pd_hotrow_min_count(const pd_hotrow_t *table);
uint64_t pd_hotrow_acts(const pd_hotrow_t *table);
uint32_t pd_hotrow_key(int rank, int group, int bank, uint32_t row);

/* DPI entry points */
void *pd_dpi_hotrow_new(int entries);
void pd_dpi_hotrow_free(void *table);
void pd_dpi_hotrow_clear(void *table);
int pd_dpi_hotrow_act(void *table, int key);
int pd_dpi_hotrow_get(void *table, int index, int *key, int *count, int *error);

#ifdef __cplusplus
}
#endif

#endif
