#ifndef PD_CODEC_MODEL_H
#define PD_CODEC_MODEL_H

#include <stddef.h>
#include <stdint.h>

#include "pd_trace_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* coded record kinds, prefix bits 7:5 */
#define PD_CODED_NEXT 1
#define PD_CODED_COL  2
#define PD_CODED_ACTN 3
#define PD_CODED_ACTF 4
#define PD_CODED_CMDS 5
#define PD_CODED_CMDF 6
#define PD_CODED_RUN  7

/* time forms, prefix bits 4:3 */
#define PD_TIME_REPEAT   0
#define PD_TIME_SHORT    1
#define PD_TIME_LONG     2
#define PD_TIME_ABSOLUTE 3

/* row forms of a COL record */
#define PD_ROW_OMITTED 0
#define PD_ROW_PRESENT 1
#define PD_ROW_UNKNOWN 2

#define PD_CODED_MAX_BYTES 13
#define PD_CONTEXT_BYTES   16
#define PD_RUN_MAX         17
#define PD_RUN_SPACING_MAX 65535
#define PD_RUN_STEP_RANK   0
#define PD_RUN_STEP_BANK   1
#define PD_RUN_STEP_NONE   2
#define PD_CODEC_BANKS     (16 * 8 * 4)

/* codec state of one subchannel */
typedef struct pd_codec_ctx {
  uint64_t t;
  uint32_t d;
  uint32_t r;
  uint32_t column;
  uint32_t location;
  int write;
  int ap;
  uint32_t s;
} pd_codec_ctx_t;

/* rows a decoder holds, per bank */
typedef struct pd_codec_rows {
  uint8_t known[PD_CODEC_BANKS];
  uint32_t row[PD_CODEC_BANKS];
} pd_codec_rows_t;

typedef struct pd_coded_cmd {
  pd_tap_cmd_t tap;
  uint64_t ts;
  uint32_t row;
  int rowvalid;
  int row_available;
} pd_coded_cmd_t;

/* one decoded coded record */
typedef struct pd_coded {
  int kind;
  int time_form;
  int subch;
  int row_form;
  size_t length;
  uint64_t delta;
  int count;
  pd_coded_cmd_t cmd[PD_RUN_MAX];
} pd_coded_t;

int pd_codec_location(int rank, int bg, int bank);
int pd_codec_bank_index(int location);

/* length of the record at bytes, 0 if more than avail bytes are needed to tell */
size_t pd_codec_length(const uint8_t *bytes, size_t avail);

/* decodes one record against ctx and rows, which it updates; returns 0 or -1 with err filled */
int pd_codec_decode(const uint8_t *bytes, pd_codec_ctx_t *ctx, pd_codec_rows_t *rows, int ts_width, int have_ref,
                    uint64_t ref, pd_coded_t *out, char *err, size_t err_size);

void pd_codec_ctx_pack(uint8_t out[PD_CONTEXT_BYTES], const pd_codec_ctx_t *ctx, int ts_width);
void pd_codec_ctx_unpack(const uint8_t in[PD_CONTEXT_BYTES], pd_codec_ctx_t *ctx, int ts_width);
int pd_codec_ctx_equal(const pd_codec_ctx_t *a, const pd_codec_ctx_t *b);

/* the open refresh run of a subchannel */
typedef struct pd_codec_run {
  int open;
  int count;
  int step;
  uint32_t spacing;
  int forced;
  int first_absolute;
  pd_tap_cmd_t first;
  pd_tap_cmd_t last;
  uint64_t first_ts;
  uint64_t last_ts;
} pd_codec_run_t;

/* encoder: shortest form per the choice rules */
typedef struct pd_codec_enc {
  int num_subch;
  int ts_width;
  pd_codec_ctx_t ctx[PD_MAX_SUBCH];
  pd_codec_rows_t sent[PD_MAX_SUBCH];
  int absolute[PD_MAX_SUBCH];
  pd_codec_run_t run[PD_MAX_SUBCH];
} pd_codec_enc_t;

void pd_codec_enc_init(pd_codec_enc_t *enc, int num_subch, int ts_width);
void pd_codec_enc_block_start(pd_codec_enc_t *enc);
void pd_codec_enc_force_absolute(pd_codec_enc_t *enc, int subch);
size_t pd_codec_enc_command(pd_codec_enc_t *enc, const pd_tap_cmd_t *tap, uint64_t ts, uint32_t row, int rowvalid,
                            uint8_t *out);
size_t pd_codec_enc_run(pd_codec_enc_t *enc, const pd_tap_cmd_t *first, int step, int count, int spacing, uint64_t ts,
                        uint8_t *out);

/* Run forming. offer takes the next command of a subchannel: a refresh that
   joins or opens the open run writes nothing, and any other command first
   writes the run it closes. out must hold two records. close writes the open
   run, for its due time, a time load, a flush or a gap. The run's record takes
   the time form of its first member, also when a gap or load was reported
   after that member, and the absolute time that the gap or load calls for
   goes to the next command. */
int pd_codec_is_refresh(const pd_tap_cmd_t *tap);
size_t pd_codec_enc_offer(pd_codec_enc_t *enc, const pd_tap_cmd_t *tap, uint64_t ts, uint32_t row, int rowvalid,
                          uint8_t *out, int *commands);
size_t pd_codec_enc_close(pd_codec_enc_t *enc, int subch, uint8_t *out, int *commands);
/* timestamp of the open run's due time, 0 with none open */
int pd_codec_enc_due(const pd_codec_enc_t *enc, int subch, uint64_t *due_ts);

/* Testbench access over DPI. command and run code one record with the given
   absolute flag and, for command, whether the decoder already holds the row;
   byte reads the last record's bytes, zero past its length, and context_byte
   the packed state after it. */
void pdcm_reset(int num_subch, int ts_width);
int pdcm_command(int subch, int cmd, int ap, int rank, int bg, int bank, int addr, long long ts, int row,
                 int rowvalid, int row_sent, int absolute);
int pdcm_run(int subch, int cmd, int ap, int rank, int bg, int bank, int step, int count, int spacing, long long ts,
             int absolute);
int pdcm_byte(int index);
int pdcm_context_byte(int subch, int index);

#ifdef __cplusplus
}
#endif

#endif
