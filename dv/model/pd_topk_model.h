#ifndef PD_TOPK_MODEL_H
#define PD_TOPK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PD_TOPK_MAX_K      64
#define PD_TOPK_MAX_VICTIM 64

/* pairs order by value, then by tag */
typedef struct pd_topk_pair {
  int64_t value;
  uint64_t tag;
} pd_topk_pair_t;

int pd_topk_pair_cmp(const pd_topk_pair_t *a, const pd_topk_pair_t *b);

/* exact top-k of the distinct pairs seen since the last clear */
typedef struct pd_topk_exact pd_topk_exact_t;

pd_topk_exact_t *pd_topk_exact_create(int k);
void pd_topk_exact_destroy(pd_topk_exact_t *exact);
void pd_topk_exact_clear(pd_topk_exact_t *exact);
void pd_topk_exact_add(pd_topk_exact_t *exact, pd_topk_pair_t pair);
int pd_topk_exact_count(const pd_topk_exact_t *exact);
pd_topk_pair_t pd_topk_exact_get(const pd_topk_exact_t *exact, int index);

/* ordered buffer with two victim banks, one clock per call */
enum pd_topk_path {
  PD_TOPK_NONE = 0,
  PD_TOPK_PLACED,
  PD_TOPK_DROPPED,
  PD_TOPK_PREPENDED,
  PD_TOPK_APPENDED,
  PD_TOPK_DISCARDED,
  PD_TOPK_VICTIM,
  PD_TOPK_BUSY,
  PD_TOPK_MISSED,
  PD_TOPK_CLEARED
};

typedef struct pd_topk_buffer pd_topk_buffer_t;

pd_topk_buffer_t *pd_topk_buffer_create(int k, int victim_depth);
void pd_topk_buffer_destroy(pd_topk_buffer_t *buffer);
void pd_topk_buffer_clear(pd_topk_buffer_t *buffer);
int pd_topk_buffer_clock(pd_topk_buffer_t *buffer, int valid, pd_topk_pair_t pair, int freeze, int clear);
int pd_topk_buffer_frozen(const pd_topk_buffer_t *buffer);
int pd_topk_buffer_ready(const pd_topk_buffer_t *buffer);
int pd_topk_buffer_busy_pulse(const pd_topk_buffer_t *buffer);
int pd_topk_buffer_missed_pulse(const pd_topk_buffer_t *buffer);
int pd_topk_buffer_count(const pd_topk_buffer_t *buffer);
pd_topk_pair_t pd_topk_buffer_get(const pd_topk_buffer_t *buffer, int index);
int pd_topk_buffer_inexact(const pd_topk_buffer_t *buffer);
uint64_t pd_topk_buffer_busy(const pd_topk_buffer_t *buffer);
uint64_t pd_topk_buffer_missed(const pd_topk_buffer_t *buffer);
uint64_t pd_topk_buffer_pairs(const pd_topk_buffer_t *buffer);
uint64_t pd_topk_buffer_path_count(const pd_topk_buffer_t *buffer, int path);
int pd_topk_buffer_exact_count(const pd_topk_buffer_t *buffer);
pd_topk_pair_t pd_topk_buffer_exact_get(const pd_topk_buffer_t *buffer, int index);

/* DPI entry points */
void *pd_dpi_topk_new(int k, int victim_depth);
void pd_dpi_topk_free(void *buffer);
void pd_dpi_topk_clear(void *buffer);
int pd_dpi_topk_clock(void *buffer, int valid, int64_t value, uint64_t tag, int freeze, int clear);
int pd_dpi_topk_frozen(void *buffer);
int pd_dpi_topk_ready(void *buffer);
int pd_dpi_topk_busy_pulse(void *buffer);
int pd_dpi_topk_missed_pulse(void *buffer);
int pd_dpi_topk_count(void *buffer);
void pd_dpi_topk_get(void *buffer, int index, int64_t *value, uint64_t *tag);
int pd_dpi_topk_exact_count(void *buffer);
void pd_dpi_topk_exact_get(void *buffer, int index, int64_t *value, uint64_t *tag);
int pd_dpi_topk_inexact(void *buffer);
uint64_t pd_dpi_topk_busy(void *buffer);
uint64_t pd_dpi_topk_missed(void *buffer);

#ifdef __cplusplus
}
#endif

#endif
