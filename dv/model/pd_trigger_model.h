#ifndef PD_TRIGGER_MODEL_H
#define PD_TRIGGER_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PD_TRIG_MAX_STATES      16
#define PD_TRIG_MAX_COMPARATORS 32
#define PD_TRIG_COUNTERS        4
#define PD_TRIG_MAX_RECORDS     64

/* register offsets in the sequencer window */
#define PD_TRIG_SEQ_CTRL          0x000
#define PD_TRIG_SEQ_STATUS        0x004
#define PD_TRIG_SEQ_FIRES         0x008
#define PD_TRIG_SEQ_RECORDS_LOST  0x00C
#define PD_TRIG_VIOL_SEL0         0x010
#define PD_TRIG_CROSS0            0x030
#define PD_TRIG_COUNTER_CFG0      0x040
#define PD_TRIG_COUNTER_THRESHOLD 0x050
#define PD_TRIG_COUNTER0          0x060
#define PD_TRIG_COMPARATOR0       0x100
#define PD_TRIG_STATE0            0x800

/* a trigger record as the sequencer writes it */
typedef struct pd_trig_record {
  int source;
  int state;
  int branch;
  int target;
  int where;
  uint64_t itime;
  /* the internal time by which the trace orders it: the later of itime and the key of the record before */
  uint64_t key;
  uint64_t ts;
  uint64_t step;
} pd_trig_record_t;

typedef struct pd_trig pd_trig_t;

pd_trig_t *pd_trig_create(int num_states, int num_comparators);
void pd_trig_destroy(pd_trig_t *trig);
void pd_trig_reset(pd_trig_t *trig);
/* returns 0 when no register is at the offset */
int pd_trig_write(pd_trig_t *trig, uint32_t offset, uint32_t value);
int pd_trig_read(const pd_trig_t *trig, uint32_t offset, uint32_t *value);

/* one step: the records that left the skid buffers in a clock, then its clock slot */
void pd_trig_step_begin(pd_trig_t *trig, uint64_t step, int trig_in, uint64_t slot_itime, uint64_t slot_ts);
void pd_trig_command(pd_trig_t *trig, int subch, int cmd, int ap, int rank, int bg, int bank, uint32_t addr,
                     uint64_t itime, uint64_t ts, uint64_t violations);
void pd_trig_step_end(pd_trig_t *trig);

/* results of the last step */
int pd_trig_fired(const pd_trig_t *trig);
int pd_trig_record_out(const pd_trig_t *trig, pd_trig_record_t *record);
int pd_trig_state(const pd_trig_t *trig);
int pd_trig_armed(const pd_trig_t *trig);
uint32_t pd_trig_counter(const pd_trig_t *trig, int index);
uint64_t pd_trig_fires(const pd_trig_t *trig);
uint64_t pd_trig_records_lost(const pd_trig_t *trig);
int pd_trig_taken(const pd_trig_t *trig);

/* DPI entry points */
void *pd_dpi_trig_new(int num_states, int num_comparators);
void pd_dpi_trig_reset(void *trig);
int pd_dpi_trig_write(void *trig, int offset, int value);
int pd_dpi_trig_read(void *trig, int offset);
void pd_dpi_trig_step_begin(void *trig, uint64_t step, int trig_in, uint64_t slot_itime, uint64_t slot_ts);
void pd_dpi_trig_command(void *trig, int subch, int cmd, int ap, int rank, int bg, int bank, int addr,
                         uint64_t itime, uint64_t ts, uint64_t violations);
void pd_dpi_trig_step_end(void *trig);
int pd_dpi_trig_fired(void *trig);
int pd_dpi_trig_record(void *trig, int *source, int *state, int *branch, int *target, int *where, uint64_t *ts);
uint64_t pd_dpi_trig_record_key(void *trig);
int pd_dpi_trig_state(void *trig);
int pd_dpi_trig_taken(void *trig);

#ifdef __cplusplus
}
#endif

#endif
