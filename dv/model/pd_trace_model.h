#ifndef PD_TRACE_MODEL_H
#define PD_TRACE_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* trace geometry */
#define PD_LINE_BYTES      64
#define PD_BLOCK_BYTES     4096
#define PD_LINES_PER_BLOCK (PD_BLOCK_BYTES / PD_LINE_BYTES)
#define PD_MAX_SUBCH       8
#define PD_RAW_TS_BITS     48

/* record kinds, first byte */
#define PD_KIND_PAD       0x00
#define PD_KIND_SYNC      0x11
#define PD_KIND_GAP       0x12
#define PD_KIND_TIME_LOAD 0x13
#define PD_KIND_VIOLATION 0x14
#define PD_KIND_TRIGGER   0x15
#define PD_KIND_HOTROW    0x16
#define PD_KIND_TOPK      0x17
/* not a byte value: a raw command record */
#define PD_KIND_COMMAND   0x100

/* record sizes in bytes */
#define PD_RAW_BYTES       12
#define PD_SYNC_BYTES      24
#define PD_GAP_BYTES       16
#define PD_TIME_LOAD_BYTES 24
#define PD_VIOLATION_BYTES 32
#define PD_TRIGGER_BYTES   16
#define PD_HOTROW_BYTES    16
#define PD_TOPK_BYTES      24

/* merge classes */
#define PD_CLS_TIME_LOAD 0
#define PD_CLS_COMMAND   1
#define PD_CLS_VIOLATION 2
#define PD_CLS_TRIGGER   3
#define PD_CLS_GAP       4
#define PD_CLS_STATS     5

/* command codes */
#define PD_CMD_ACT   1
#define PD_CMD_RD    2
#define PD_CMD_WR    3
#define PD_CMD_PREAB 4
#define PD_CMD_PRESB 5
#define PD_CMD_PREPB 6
#define PD_CMD_REFAB 7
#define PD_CMD_REFSB 8
#define PD_CMD_RFMAB 9
#define PD_CMD_RFMSB 10
#define PD_CMD_MRW   11
#define PD_CMD_MRR   12
#define PD_CMD_SRE   13
#define PD_CMD_SRX   14
#define PD_CMD_PDE   15
#define PD_CMD_PDX   16
/* raw cmd field of a code outside the table, which then stands in col bits 4:0 */
#define PD_RAW_ESCAPE 31

#define PD_NUM_RULES 43

/* counters read with pd_dec_count */
enum pd_count {
  PD_COUNT_LINES = 0,
  PD_COUNT_BLOCKS,
  PD_COUNT_RECORDS,
  PD_COUNT_COMMANDS,
  PD_COUNT_GAPS,
  PD_COUNT_GAP_LOST_CMDS,
  PD_COUNT_TIME_LOADS,
  PD_COUNT_VIOLATIONS,
  PD_COUNT_TRIGGERS,
  PD_COUNT_PAD_BYTES,
  PD_COUNT_ERRORS,
  PD_COUNT_WARNINGS,
  PD_COUNT_SEQ,
  PD_COUNT_MATCHED,
  PD_COUNT_MISSING,
  PD_COUNT_SKID_LOST0,
  PD_COUNT_TRACE_LOST0 = PD_COUNT_SKID_LOST0 + PD_MAX_SUBCH,
  PD_COUNT_SIDE_LOST = PD_COUNT_TRACE_LOST0 + PD_MAX_SUBCH,
  PD_COUNT_FIRST_SEQ,
  PD_COUNT_FIRST_COUNT,
  PD_COUNT_HOTROWS,
  PD_COUNT_TOPKS,
  PD_COUNT_CODED_BYTES0,
  PD_COUNT_CODED_CMDS0 = PD_COUNT_CODED_BYTES0 + PD_MAX_SUBCH,
  PD_COUNT_CODED_RECORDS = PD_COUNT_CODED_CMDS0 + PD_MAX_SUBCH,
  PD_COUNT_RUNS,
  PD_COUNT_ROWS_UNAVAILABLE,
  PD_COUNT_NUM
};

/* a tap command as the scheduler issued it */
typedef struct pd_tap_cmd {
  int subch;
  int cmd;
  int ap;
  int rank;
  int bg;
  int bank;
  uint32_t addr;
} pd_tap_cmd_t;

/* one decoded record */
typedef struct pd_record {
  int kind;
  int subch;
  uint64_t index;      /* records before it since capture start */
  uint64_t line;       /* global line of its first byte */
  uint64_t itime;      /* internal time as far as the decoder knows it */
  uint64_t ts;         /* full timestamp (command, trigger, sync, load new) */
  /* raw command */
  pd_tap_cmd_t tap;
  uint32_t row;
  uint32_t col;
  int rowvalid;
  /* gap */
  int source;
  uint32_t count;
  uint64_t first_ts;
  uint64_t last_ts;
  /* time-load */
  uint64_t new_ts;
  uint64_t old_ts;
  /* violation */
  int rule;
  int straddle;
  uint64_t others;
  uint64_t second_ts;
  uint32_t measured;
  uint32_t programmed;
  int first_cmd;
  int second_cmd;
  /* trigger */
  int state;
  int branch;
  int target;
  int where;
  /* hot-row and top-k */
  int inexact;
  int entry;
  int entries;
  int unit;
  int64_t value;
  uint32_t tag;
  /* sync */
  int flags;
  uint32_t ctxlen;
  uint32_t seq;
  uint64_t rec_count;
} pd_record_t;

typedef struct pd_sb pd_sb_t;
typedef struct pd_dec pd_dec_t;

/* expected log */
pd_sb_t *pd_sb_create(int num_subch, int ts_width);
void pd_sb_destroy(pd_sb_t *sb);
void pd_sb_reset(pd_sb_t *sb);
void pd_sb_add_command(pd_sb_t *sb, const pd_tap_cmd_t *tap, uint64_t itime, uint64_t ts, int optional);
void pd_sb_add_load(pd_sb_t *sb, uint64_t itime, uint64_t new_ts, uint64_t old_ts, int optional);
void pd_sb_add_trigger(pd_sb_t *sb, uint64_t itime, uint64_t ts, int optional);
size_t pd_sb_commands(const pd_sb_t *sb, int subch);

/* decoder; sb may be NULL to decode without a scoreboard */
pd_dec_t *pd_dec_create(pd_sb_t *sb, int num_subch, int ts_width, const char *name);
void pd_dec_destroy(pd_dec_t *dec);
void pd_dec_begin(pd_dec_t *dec, int at_capture_start, int offset_known, uint64_t offset);
void pd_dec_set_reference(pd_dec_t *dec, uint64_t ts);
void pd_dec_set_codec(pd_dec_t *dec, int codec);
void pd_dec_keep_commands(pd_dec_t *dec, int keep);
void pd_dec_allow_line_pad(pd_dec_t *dec, int allow);
void pd_dec_set_verbose(pd_dec_t *dec, int verbose);
int pd_dec_feed_line(pd_dec_t *dec, const uint8_t line[PD_LINE_BYTES]);
int pd_dec_feed_tail(pd_dec_t *dec, const uint8_t line[PD_LINE_BYTES]);
int pd_dec_finish(pd_dec_t *dec, int head_open, int tail_open);
int pd_dec_pop(pd_dec_t *dec, pd_record_t *rec);
uint64_t pd_dec_count(const pd_dec_t *dec, int which);
int pd_dec_errors(const pd_dec_t *dec);
uint64_t pd_dec_offset(const pd_dec_t *dec);
int64_t pd_dec_block_of(const pd_dec_t *dec, uint64_t index);
int64_t pd_dec_block_count(const pd_dec_t *dec, uint32_t seq);
void pd_dec_report(const pd_dec_t *dec);

/* encoders, used by the unit tests and for building reference streams */
size_t pd_enc_raw(uint8_t *out, const pd_tap_cmd_t *tap, uint32_t row, int rowvalid, uint64_t ts);
size_t pd_enc_sync(uint8_t *out, int flags, uint32_t seq, uint64_t ts, uint64_t count);
size_t pd_enc_gap(uint8_t *out, int subch, int source, uint32_t count, uint64_t first, uint64_t last);
size_t pd_enc_time_load(uint8_t *out, uint64_t new_ts, uint64_t old_ts);
size_t pd_enc_trigger(uint8_t *out, int source, int state, int branch, uint64_t ts);
size_t pd_enc_violation(uint8_t *out, const pd_record_t *rec);

/* DPI entry points */
void *pd_dpi_sb_new(int num_subch, int ts_width);
void pd_dpi_sb_reset(void *sb);
void pd_dpi_sb_cmd(void *sb, int subch, int cmd, int ap, int rank, int bg, int bank, int addr,
                   uint64_t itime, uint64_t ts, int optional);
void pd_dpi_sb_load(void *sb, uint64_t itime, uint64_t new_ts, uint64_t old_ts, int optional);
void pd_dpi_sb_trigger(void *sb, uint64_t itime, uint64_t ts, int optional);
void *pd_dpi_dec_new(void *sb, int num_subch, int ts_width, const char *name);
void pd_dpi_dec_begin(void *dec, int at_capture_start, int offset_known, uint64_t offset);
void pd_dpi_dec_reference(void *dec, uint64_t ts);
void pd_dpi_dec_verbose(void *dec, int verbose);
void pd_dpi_dec_codec(void *dec, int codec);
void pd_dpi_dec_keep(void *dec, int keep);
void pd_dpi_dec_line_pad(void *dec, int allow);
void pd_dpi_dec_free(void *dec);
int pd_dpi_dec_line(void *dec, const uint32_t *line);
int pd_dpi_dec_tail(void *dec, const uint32_t *line);
int pd_dpi_dec_finish(void *dec, int head_open, int tail_open);
int pd_dpi_dec_pop(void *dec, int *kind, int *subch, uint64_t *index, uint64_t *line, uint64_t *ts,
                   uint64_t *field_a, uint64_t *field_b, uint64_t *field_c);
uint64_t pd_dpi_dec_count(void *dec, int which);
int pd_dpi_dec_errors(void *dec);
void pd_dpi_dec_report(void *dec);
int64_t pd_dpi_dec_block_of(void *dec, uint64_t index);
int64_t pd_dpi_dec_block_count(void *dec, uint64_t seq);

#ifdef __cplusplus
}
#endif

#endif
