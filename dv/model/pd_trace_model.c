#include "pd_trace_model.h"

#include "pd_codec_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PD_M48        ((UINT64_C(1) << 48) - 1)
#define PD_SPACING_MAX ((UINT32_C(1) << 24) - 1)
#define PD_PRINT_LIMIT 40
#define PD_GIVE_UP    2000
#define PD_RECENT     64
#define PD_CODEC_GAPS 16

/* growable arrays */

typedef struct {
  uint64_t key;
  uint64_t itime;
  uint64_t ts;
  int optional;
} pd_exp_t;

typedef struct {
  uint64_t itime;
  uint64_t a;
  uint64_t b;
  int optional;
} pd_side_t;

typedef struct {
  size_t first;
  size_t last;
  uint32_t count;
  uint64_t first_ts;
  uint64_t last_ts;
  uint64_t index;
  size_t demand;
} pd_gap_t;

typedef struct {
  void *data;
  size_t size;
  size_t count;
  size_t capacity;
} pd_vec_t;

static void *vec_push(pd_vec_t *vec, size_t size)
{
  if (vec->size == 0) {
    vec->size = size;
  }
  if (vec->count == vec->capacity) {
    size_t capacity = vec->capacity ? 2 * vec->capacity : 64;
    void *data = realloc(vec->data, capacity * vec->size);
    if (!data) {
      fprintf(stderr, "pd_trace_model: out of memory\n");
      abort();
    }
    vec->data = data;
    vec->capacity = capacity;
  }
  vec->count++;
  return (char *)vec->data + (vec->count - 1) * vec->size;
}

static void vec_free(pd_vec_t *vec)
{
  free(vec->data);
  memset(vec, 0, sizeof(*vec));
}

#define VEC_AT(vec, type, i) (((type *)(vec).data)[i])

/* little-endian fields */

static uint64_t get_le(const uint8_t *bytes, int count)
{
  uint64_t value = 0;
  for (int i = count - 1; i >= 0; i--) {
    value = (value << 8) | bytes[i];
  }
  return value;
}

static void put_le(uint8_t *bytes, uint64_t value, int count)
{
  for (int i = 0; i < count; i++) {
    bytes[i] = (uint8_t)(value >> (8 * i));
  }
}

static uint64_t get_bits(const uint8_t *bytes, int low, int width)
{
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    value |= (uint64_t)((bytes[bit >> 3] >> (bit & 7)) & 1u) << i;
  }
  return value;
}

static void put_bits(uint8_t *bytes, int low, int width, uint64_t value)
{
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    uint8_t mask = (uint8_t)(1u << (bit & 7));
    if ((value >> i) & 1u) {
      bytes[bit >> 3] |= mask;
    } else {
      bytes[bit >> 3] &= (uint8_t)~mask;
    }
  }
}

static int is_column(int cmd)
{
  return cmd == PD_CMD_RD || cmd == PD_CMD_WR;
}

static int in_table(int cmd)
{
  return cmd >= PD_CMD_ACT && cmd <= PD_CMD_PDX;
}

static uint64_t tap_key(const pd_tap_cmd_t *tap)
{
  return (uint64_t)(tap->cmd & 0x1f) | ((uint64_t)(tap->ap & 1) << 5) | ((uint64_t)(tap->rank & 0xf) << 6) |
         ((uint64_t)(tap->bg & 7) << 10) | ((uint64_t)(tap->bank & 3) << 13) |
         ((uint64_t)(tap->addr & 0x3ffff) << 15);
}

static void key_tap(uint64_t key, pd_tap_cmd_t *tap)
{
  tap->cmd = (int)(key & 0x1f);
  tap->ap = (int)((key >> 5) & 1);
  tap->rank = (int)((key >> 6) & 0xf);
  tap->bg = (int)((key >> 10) & 7);
  tap->bank = (int)((key >> 13) & 3);
  tap->addr = (uint32_t)((key >> 15) & 0x3ffff);
}

/* expected log */

struct pd_sb {
  int num_subch;
  int ts_width;
  uint64_t ts_mask;
  pd_vec_t cmd[PD_MAX_SUBCH];
  pd_vec_t loads;
  pd_vec_t triggers;
};

static uint64_t width_mask(int width)
{
  return width >= 64 ? ~UINT64_C(0) : ((UINT64_C(1) << width) - 1);
}

pd_sb_t *pd_sb_create(int num_subch, int ts_width)
{
  pd_sb_t *sb = calloc(1, sizeof(*sb));
  if (!sb) {
    return NULL;
  }
  sb->num_subch = num_subch;
  sb->ts_width = ts_width;
  sb->ts_mask = width_mask(ts_width);
  return sb;
}

void pd_sb_reset(pd_sb_t *sb)
{
  for (int s = 0; s < PD_MAX_SUBCH; s++) {
    vec_free(&sb->cmd[s]);
  }
  vec_free(&sb->loads);
  vec_free(&sb->triggers);
}

void pd_sb_destroy(pd_sb_t *sb)
{
  if (!sb) {
    return;
  }
  pd_sb_reset(sb);
  free(sb);
}

void pd_sb_add_command(pd_sb_t *sb, const pd_tap_cmd_t *tap, uint64_t itime, uint64_t ts, int optional)
{
  if (tap->subch < 0 || tap->subch >= PD_MAX_SUBCH) {
    fprintf(stderr, "pd_trace_model: expected command on subchannel %d ignored\n", tap->subch);
    return;
  }
  pd_exp_t *entry = vec_push(&sb->cmd[tap->subch], sizeof(pd_exp_t));
  entry->key = tap_key(tap);
  entry->itime = itime;
  entry->ts = ts & sb->ts_mask;
  entry->optional = optional;
}

void pd_sb_add_load(pd_sb_t *sb, uint64_t itime, uint64_t new_ts, uint64_t old_ts, int optional)
{
  pd_side_t *entry = vec_push(&sb->loads, sizeof(pd_side_t));
  entry->itime = itime;
  entry->a = new_ts & sb->ts_mask;
  entry->b = old_ts & sb->ts_mask;
  entry->optional = optional;
}

void pd_sb_add_trigger(pd_sb_t *sb, uint64_t itime, uint64_t ts, int optional)
{
  pd_side_t *entry = vec_push(&sb->triggers, sizeof(pd_side_t));
  entry->itime = itime;
  entry->a = ts & sb->ts_mask;
  entry->b = 0;
  entry->optional = optional;
}

size_t pd_sb_commands(const pd_sb_t *sb, int subch)
{
  return sb->cmd[subch].count;
}

/* decoder state */

typedef struct {
  uint64_t ts;
  int cmd;
  int rank;
} pd_recent_t;

typedef struct {
  uint32_t seq;
  uint64_t count;
} pd_block_t;

struct pd_dec {
  pd_sb_t *sb;
  char name[48];
  int num_subch;
  int ts_width;
  uint64_t ts_mask;
  int codec;
  int keep_commands;
  int line_pad;
  int verbose;

  /* stream position */
  int begun;
  int at_capture_start;
  int ended;
  int gave_up;
  uint64_t lines;
  uint8_t block[PD_BLOCK_BYTES];
  size_t fill;
  size_t pos;
  int lost;
  int resync;
  int in_padding;
  size_t pad_start;
  int prev_pad_pending;
  size_t prev_pad_len;
  uint32_t prev_pad_seq;
  int saw_record_in_block;

  /* sync state */
  int have_seq;
  uint32_t seq_expect;
  int have_count;
  uint64_t rec_count;
  int have_last_ts;
  uint64_t last_ts;
  int have_ref;
  uint64_t ts_ref;
  int external_ref;

  /* time base */
  int offset_absolute;
  uint64_t offset;
  int have_order;
  uint64_t order_itime;
  int order_cls;
  int order_subch;
  int seq_placed;
  int seq_unsure;
  uint64_t seq_place;

  /* scoreboard matching */
  size_t next_cmd[PD_MAX_SUBCH];
  pd_vec_t missing[PD_MAX_SUBCH];
  pd_vec_t gaps[PD_MAX_SUBCH];
  size_t next_load;
  size_t next_trigger;
  pd_vec_t missing_loads;
  pd_vec_t missing_triggers;
  int have_first_key;
  /* members of a refresh run, written at the run's close, set no horizon */
  int in_run;
  uint64_t first_itime;
  int first_subch;
  int have_last_key;
  uint64_t last_itime;
  int last_subch;

  /* codec state per subchannel; absolute is 0 free, 1 required, 2 not known */
  pd_codec_ctx_t codec_ctx[PD_MAX_SUBCH];
  pd_codec_rows_t codec_rows[PD_MAX_SUBCH];
  int codec_known[PD_MAX_SUBCH];
  int codec_absolute[PD_MAX_SUBCH];
  /* first lost commands of the gaps (source 0 or 1) whose next command is not yet read, in time order */
  int codec_gaps[PD_MAX_SUBCH];
  uint64_t codec_gap_itime[PD_MAX_SUBCH][PD_CODEC_GAPS];

  pd_recent_t recent[PD_MAX_SUBCH][PD_RECENT];
  unsigned recent_head[PD_MAX_SUBCH];

  pd_vec_t blocks;
  pd_vec_t queue;
  size_t queue_head;

  uint64_t counts[PD_COUNT_NUM];
  int errors;
  int warnings;
  int finished;
};

static void dec_message(pd_dec_t *dec, int is_error, const char *fmt, va_list args)
{
  int printed = dec->errors + dec->warnings;
  if (dec->verbose < 0 || printed > PD_PRINT_LIMIT) {
    return;
  }
  if (printed == PD_PRINT_LIMIT) {
    printf("[%s] further messages suppressed\n", dec->name);
    return;
  }
  uint64_t block_first = dec->lines - dec->fill / PD_LINE_BYTES;
  printf("[%s] %s at line %llu byte %zu: ", dec->name, is_error ? "ERROR" : "warning",
         (unsigned long long)(block_first + dec->pos / PD_LINE_BYTES), dec->pos % PD_LINE_BYTES);
  vprintf(fmt, args);
  printf("\n");
  fflush(stdout);
}

static void dec_error(pd_dec_t *dec, const char *fmt, ...)
{
  va_list args;
  va_start(args, fmt);
  dec_message(dec, 1, fmt, args);
  va_end(args);
  dec->errors++;
  if (dec->errors >= PD_GIVE_UP && !dec->gave_up) {
    dec->gave_up = 1;
    printf("[%s] too many errors, matching stopped\n", dec->name);
  }
}

static void dec_warning(pd_dec_t *dec, const char *fmt, ...)
{
  va_list args;
  va_start(args, fmt);
  dec_message(dec, 0, fmt, args);
  va_end(args);
  dec->warnings++;
}

static void dec_reset_state(pd_dec_t *dec)
{
  pd_sb_t *sb = dec->sb;
  char name[sizeof(dec->name)];
  int num_subch = dec->num_subch;
  int ts_width = dec->ts_width;
  int codec = dec->codec;
  int keep = dec->keep_commands;
  int line_pad = dec->line_pad;
  int verbose = dec->verbose;
  memcpy(name, dec->name, sizeof(name));
  for (int s = 0; s < PD_MAX_SUBCH; s++) {
    vec_free(&dec->missing[s]);
    vec_free(&dec->gaps[s]);
  }
  vec_free(&dec->missing_loads);
  vec_free(&dec->missing_triggers);
  vec_free(&dec->blocks);
  vec_free(&dec->queue);
  memset(dec, 0, sizeof(*dec));
  dec->sb = sb;
  memcpy(dec->name, name, sizeof(name));
  dec->num_subch = num_subch;
  dec->ts_width = ts_width;
  dec->ts_mask = width_mask(ts_width);
  dec->codec = codec;
  dec->line_pad = line_pad;
  dec->keep_commands = keep;
  dec->verbose = verbose;
}

pd_dec_t *pd_dec_create(pd_sb_t *sb, int num_subch, int ts_width, const char *name)
{
  pd_dec_t *dec = calloc(1, sizeof(*dec));
  if (!dec) {
    return NULL;
  }
  dec->sb = sb;
  snprintf(dec->name, sizeof(dec->name), "%s", name ? name : "decoder");
  dec->num_subch = num_subch;
  dec->ts_width = ts_width;
  dec->ts_mask = width_mask(ts_width);
  pd_dec_begin(dec, 1, 1, 0);
  return dec;
}

void pd_dec_destroy(pd_dec_t *dec)
{
  if (!dec) {
    return;
  }
  for (int s = 0; s < PD_MAX_SUBCH; s++) {
    vec_free(&dec->missing[s]);
    vec_free(&dec->gaps[s]);
  }
  vec_free(&dec->missing_loads);
  vec_free(&dec->missing_triggers);
  vec_free(&dec->blocks);
  vec_free(&dec->queue);
  free(dec);
}

void pd_dec_begin(pd_dec_t *dec, int at_capture_start, int offset_known, uint64_t offset)
{
  dec_reset_state(dec);
  dec->begun = 1;
  dec->at_capture_start = at_capture_start;
  if (at_capture_start) {
    dec->have_seq = 1;
    dec->seq_expect = 0;
    dec->have_count = 1;
    dec->rec_count = 0;
    dec->have_last_ts = 1;
    dec->last_ts = 0;
  }
  dec->offset_absolute = offset_known;
  dec->offset = offset_known ? (offset & dec->ts_mask) : 0;
  for (int s = 0; s < PD_MAX_SUBCH; s++) {
    dec->codec_known[s] = at_capture_start;
    dec->codec_absolute[s] = at_capture_start ? 1 : 2;
  }
}

void pd_dec_set_reference(pd_dec_t *dec, uint64_t ts)
{
  dec->ts_ref = ts & dec->ts_mask;
  dec->have_ref = 1;
  dec->external_ref = 1;
}

void pd_dec_set_codec(pd_dec_t *dec, int codec)
{
  dec->codec = codec;
}

void pd_dec_keep_commands(pd_dec_t *dec, int keep)
{
  dec->keep_commands = keep;
}

void pd_dec_allow_line_pad(pd_dec_t *dec, int allow)
{
  dec->line_pad = allow;
}

void pd_dec_set_verbose(pd_dec_t *dec, int verbose)
{
  dec->verbose = verbose;
}

/* time helpers */

static uint64_t extend_ts(pd_dec_t *dec, uint64_t low)
{
  low &= PD_M48;
  if (dec->ts_width <= PD_RAW_TS_BITS || !dec->have_ref) {
    return low & dec->ts_mask;
  }
  uint64_t delta = (low - (dec->ts_ref & PD_M48)) & PD_M48;
  if (delta >> 47) {
    delta |= ~PD_M48;
  }
  return (dec->ts_ref + delta) & dec->ts_mask;
}

static int time_before(const pd_dec_t *dec, uint64_t a, uint64_t b)
{
  uint64_t diff = (b - a) & dec->ts_mask;
  return diff != 0 && ((diff >> (dec->ts_width - 1)) & 1u) == 0;
}

static void check_order(pd_dec_t *dec, uint64_t itime, int cls, int subch, const char *what)
{
  if (dec->have_order) {
    int later = 0;
    int earlier = 0;
    if (itime != dec->order_itime) {
      later = time_before(dec, dec->order_itime, itime);
      earlier = !later;
    } else if (cls != dec->order_cls) {
      earlier = cls < dec->order_cls;
    } else {
      earlier = subch < dec->order_subch;
    }
    if (earlier) {
      dec_error(dec, "%s out of order: (itime %llu, class %d, subch %d) after (itime %llu, class %d, subch %d)",
                what, (unsigned long long)itime, cls, subch, (unsigned long long)dec->order_itime,
                dec->order_cls, dec->order_subch);
    }
  }
  dec->have_order = 1;
  dec->order_itime = itime;
  dec->order_cls = cls;
  dec->order_subch = subch;
}

/* A sequencer trigger record is placed at the later of its own time and the place of the one before. For the
   first one decoded, and after a trigger gap, the place before is not known, so a record that trails the order
   there is taken at the order's time. */
static uint64_t seq_trigger_place(pd_dec_t *dec, uint64_t itime)
{
  uint64_t place = itime;
  if (dec->seq_placed && time_before(dec, place, dec->seq_place)) {
    place = dec->seq_place;
  }
  if ((!dec->seq_placed || dec->seq_unsure) && dec->have_order && time_before(dec, place, dec->order_itime)) {
    place = dec->order_itime;
  }
  dec->seq_placed = 1;
  dec->seq_unsure = 0;
  dec->seq_place = place;
  return place;
}

/* a run's record lies after its last member and no later than its due time */
static void check_run_order(pd_dec_t *dec, uint64_t last_itime, uint64_t spacing, int subch)
{
  uint64_t due = (last_itime + spacing) & dec->ts_mask;
  if (dec->have_order) {
    int late = time_before(dec, due, dec->order_itime) ||
               (dec->order_itime == due && (dec->order_cls > PD_CLS_COMMAND ||
                                            (dec->order_cls == PD_CLS_COMMAND && dec->order_subch > subch)));
    if (late) {
      dec_error(dec, "refresh run of subch %d written after its due time %llu: (itime %llu, class %d, subch %d) before it",
                subch, (unsigned long long)due, (unsigned long long)dec->order_itime, dec->order_cls,
                dec->order_subch);
    }
    if (!time_before(dec, dec->order_itime, last_itime)) {
      return;
    }
  }
  dec->have_order = 1;
  dec->order_itime = last_itime;
  dec->order_cls = PD_CLS_COMMAND;
  dec->order_subch = subch;
}

static void note_timestamp(pd_dec_t *dec, uint64_t full)
{
  dec->ts_ref = full;
  dec->have_ref = 1;
  dec->last_ts = full;
  dec->have_last_ts = 1;
}

static uint64_t to_itime(const pd_dec_t *dec, uint64_t full)
{
  return (full - dec->offset) & dec->ts_mask;
}

static void queue_record(pd_dec_t *dec, const pd_record_t *rec)
{
  pd_record_t *slot = vec_push(&dec->queue, sizeof(pd_record_t));
  *slot = *rec;
}

static void horizon_note(pd_dec_t *dec, uint64_t itime, int subch)
{
  if (!dec->have_first_key) {
    dec->have_first_key = 1;
    dec->first_itime = itime;
    dec->first_subch = subch;
  }
  dec->have_last_key = 1;
  dec->last_itime = itime;
  dec->last_subch = subch;
}

/* command matching */

static void match_command(pd_dec_t *dec, const pd_record_t *rec)
{
  pd_sb_t *sb = dec->sb;
  if (!sb || dec->gave_up) {
    return;
  }
  int subch = rec->subch;
  pd_vec_t *log = &sb->cmd[subch];
  uint64_t key = tap_key(&rec->tap);
  uint64_t ts = rec->ts & sb->ts_mask;
  size_t start = dec->next_cmd[subch];
  size_t found = log->count;
  for (size_t i = start; i < log->count; i++) {
    const pd_exp_t *entry = &VEC_AT(*log, pd_exp_t, i);
    if (entry->key == key && entry->ts == ts) {
      found = i;
      break;
    }
  }
  if (found == log->count) {
    dec_error(dec,
              "command not expected here (lost order, duplicate or corrupt): subch %d cmd %d ap %d rank %d bg %d "
              "bank %d addr 0x%05x ts 0x%llx",
              subch, rec->tap.cmd, rec->tap.ap, rec->tap.rank, rec->tap.bg, rec->tap.bank, rec->tap.addr,
              (unsigned long long)ts);
    if (start < log->count && dec->verbose >= 0 && dec->errors + dec->warnings <= PD_PRINT_LIMIT) {
      const pd_exp_t *entry = &VEC_AT(*log, pd_exp_t, start);
      pd_tap_cmd_t want;
      key_tap(entry->key, &want);
      printf("[%s]   next expected on subch %d: cmd %d ap %d rank %d bg %d bank %d addr 0x%05x ts 0x%llx itime %llu\n",
             dec->name, subch, want.cmd, want.ap, want.rank, want.bg, want.bank, want.addr,
             (unsigned long long)entry->ts, (unsigned long long)entry->itime);
    }
    return;
  }
  for (size_t i = start; i < found; i++) {
    size_t *slot = vec_push(&dec->missing[subch], sizeof(size_t));
    *slot = i;
  }
  dec->next_cmd[subch] = found + 1;
  dec->counts[PD_COUNT_MATCHED]++;
  const pd_exp_t *entry = &VEC_AT(*log, pd_exp_t, found);
  if (dec->offset_absolute && (rec->itime & sb->ts_mask) != (entry->itime & sb->ts_mask)) {
    dec_error(dec, "command subch %d ts 0x%llx decodes to internal time %llu, tap clock gives %llu", subch,
              (unsigned long long)ts, (unsigned long long)rec->itime, (unsigned long long)entry->itime);
  }
  if (!dec->in_run) {
    horizon_note(dec, entry->itime, subch);
  }
}

static void match_side(pd_dec_t *dec, pd_vec_t *log, size_t *next, pd_vec_t *missing, uint64_t a, uint64_t b,
                       uint64_t itime, const char *what)
{
  if (!dec->sb || dec->gave_up) {
    return;
  }
  size_t found = log->count;
  for (size_t i = *next; i < log->count; i++) {
    const pd_side_t *entry = &VEC_AT(*log, pd_side_t, i);
    if (entry->a == (a & dec->ts_mask) && entry->b == (b & dec->ts_mask)) {
      found = i;
      break;
    }
  }
  if (found == log->count) {
    dec_error(dec, "%s record not expected here: 0x%llx 0x%llx", what, (unsigned long long)a, (unsigned long long)b);
    return;
  }
  for (size_t i = *next; i < found; i++) {
    size_t *slot = vec_push(missing, sizeof(size_t));
    *slot = i;
  }
  *next = found + 1;
  const pd_side_t *entry = &VEC_AT(*log, pd_side_t, found);
  if (dec->offset_absolute && (itime & dec->ts_mask) != (entry->itime & dec->ts_mask)) {
    dec_error(dec, "%s record decodes to internal time %llu, expected %llu", what, (unsigned long long)itime,
              (unsigned long long)entry->itime);
  }
}

/* record handlers */

static void handle_context(pd_dec_t *dec, const uint8_t *bytes, uint32_t ctxlen)
{
  if (ctxlen != (uint32_t)(PD_CONTEXT_BYTES * dec->num_subch)) {
    dec_error(dec, "sync ctxlen %u with the codec on, %d subchannels need %d", ctxlen, dec->num_subch,
              PD_CONTEXT_BYTES * dec->num_subch);
    return;
  }
  for (int s = 0; s < dec->num_subch; s++) {
    const uint8_t *field = bytes + PD_SYNC_BYTES + PD_CONTEXT_BYTES * s;
    pd_codec_ctx_t ctx;
    pd_codec_ctx_unpack(field, &ctx, dec->ts_width);
    if ((get_le(field, 8) & ~dec->ts_mask) != 0 || (field[15] & 0xf8) != 0) {
      dec_error(dec, "sync context of subchannel %d has reserved bits set", s);
    }
    if (dec->codec_known[s] && !pd_codec_ctx_equal(&ctx, &dec->codec_ctx[s])) {
      const pd_codec_ctx_t *own = &dec->codec_ctx[s];
      dec_error(dec,
                "sync context of subchannel %d differs from the decoded state: T 0x%llx/0x%llx D %u/%u R 0x%05x/0x%05x "
                "P.column 0x%03x/0x%03x P.location 0x%03x/0x%03x P.write %d/%d P.ap %d/%d S 0x%03x/0x%03x "
                "(sync/decoder)",
                s, (unsigned long long)ctx.t, (unsigned long long)own->t, ctx.d, own->d, ctx.r, own->r, ctx.column,
                own->column, ctx.location, own->location, ctx.write, own->write, ctx.ap, own->ap, ctx.s, own->s);
    }
    dec->codec_ctx[s] = ctx;
    dec->codec_known[s] = 1;
  }
}

static void handle_sync(pd_dec_t *dec, const uint8_t *bytes, uint64_t line)
{
  pd_record_t rec;
  memset(&rec, 0, sizeof(rec));
  rec.kind = PD_KIND_SYNC;
  rec.line = line;
  rec.flags = bytes[1];
  rec.ctxlen = (uint32_t)get_le(bytes + 2, 2);
  rec.seq = (uint32_t)get_le(bytes + 4, 4);
  rec.ts = get_le(bytes + 8, 8);
  rec.rec_count = get_le(bytes + 16, 8);
  rec.index = rec.rec_count;

  int codec = rec.flags & 1;
  int subch_field = (rec.flags >> 1) & 7;
  int wide = (rec.flags >> 4) & 1;
  if (codec != dec->codec) {
    dec_error(dec, "sync codec flag %d, capture runs with codec %d", codec, dec->codec);
  }
  if (subch_field != dec->num_subch - 1) {
    dec_error(dec, "sync subchannel field %d, build has %d subchannels", subch_field, dec->num_subch);
  }
  if (wide != (dec->ts_width > PD_RAW_TS_BITS)) {
    dec_error(dec, "sync wide-timestamp flag %d with TsWidth %d", wide, dec->ts_width);
  }
  if (rec.flags & 0xe0) {
    dec_error(dec, "sync flags reserved bits set: 0x%02x", rec.flags);
  }
  if (!codec && rec.ctxlen != 0) {
    dec_error(dec, "sync ctxlen %u with the codec off", rec.ctxlen);
  }
  if (rec.ts & ~dec->ts_mask) {
    dec_error(dec, "sync ts 0x%llx wider than TsWidth", (unsigned long long)rec.ts);
  }
  if (dec->have_seq && rec.seq != dec->seq_expect) {
    dec_error(dec, "sync seq %u, expected %u", rec.seq, dec->seq_expect);
  }
  if (!dec->have_seq) {
    dec->counts[PD_COUNT_FIRST_SEQ] = rec.seq;
  }
  dec->have_seq = 1;
  dec->seq_expect = rec.seq + 1;
  dec->counts[PD_COUNT_SEQ] = rec.seq;
  /* after a block that could not be parsed, the count and time restart from this sync */
  if (dec->resync) {
    dec->have_count = 0;
    dec->have_last_ts = 0;
    dec->resync = 0;
  }
  if (dec->have_count && rec.rec_count != dec->rec_count) {
    dec_error(dec, "sync count %llu, decoder counted %llu records", (unsigned long long)rec.rec_count,
              (unsigned long long)dec->rec_count);
  }
  if (!dec->have_count && dec->counts[PD_COUNT_BLOCKS] == 0) {
    dec->counts[PD_COUNT_FIRST_COUNT] = rec.rec_count;
  }
  dec->have_count = 1;
  dec->rec_count = rec.rec_count;
  if (dec->have_last_ts && (rec.ts & dec->ts_mask) != dec->last_ts) {
    dec_error(dec, "sync ts 0x%llx, last timestamped record had 0x%llx", (unsigned long long)rec.ts,
              (unsigned long long)dec->last_ts);
  }
  /* the first sync of a capture says zero, which is no reference for a wide timestamp */
  if (dec->external_ref && dec->at_capture_start && rec.seq == 0 && rec.ts == 0) {
    dec->last_ts = 0;
  } else {
    note_timestamp(dec, rec.ts & dec->ts_mask);
  }

  if (codec) {
    handle_context(dec, bytes, rec.ctxlen);
  }

  pd_block_t *block = vec_push(&dec->blocks, sizeof(pd_block_t));
  block->seq = rec.seq;
  block->count = rec.rec_count;
  dec->counts[PD_COUNT_BLOCKS]++;
  queue_record(dec, &rec);
}

static void handle_command(pd_dec_t *dec, const uint8_t *bytes, pd_record_t *rec)
{
  rec->kind = PD_KIND_COMMAND;
  rec->tap.cmd = (int)get_bits(bytes, 0, 5);
  rec->tap.ap = (int)get_bits(bytes, 5, 1);
  rec->subch = (int)get_bits(bytes, 6, 3);
  rec->tap.subch = rec->subch;
  rec->tap.rank = (int)get_bits(bytes, 9, 4);
  rec->tap.bg = (int)get_bits(bytes, 13, 3);
  rec->tap.bank = (int)get_bits(bytes, 16, 2);
  rec->row = (uint32_t)get_bits(bytes, 18, 18);
  rec->col = (uint32_t)get_bits(bytes, 36, 11);
  uint64_t low = get_bits(bytes, 47, 48);
  rec->rowvalid = (int)get_bits(bytes, 95, 1);
  rec->ts = extend_ts(dec, low);
  int escaped = rec->tap.cmd == PD_RAW_ESCAPE;
  if (escaped) {
    rec->tap.cmd = (int)(rec->col & 0x1f);
  }
  rec->tap.addr = is_column(rec->tap.cmd) ? rec->col : rec->row;
  note_timestamp(dec, rec->ts);
  rec->itime = to_itime(dec, rec->ts);

  if (rec->subch >= dec->num_subch) {
    dec_error(dec, "command on subchannel %d of a %d-subchannel build", rec->subch, dec->num_subch);
    return;
  }
  if (escaped) {
    if (in_table(rec->tap.cmd) || (rec->col >> 5) != 0) {
      dec_error(dec, "escaped command record carries column 0x%03x, not a code outside the table", rec->col);
    }
  } else if (is_column(rec->tap.cmd)) {
    if (!rec->rowvalid && rec->row != 0) {
      dec_error(dec, "column command with rowvalid 0 carries row 0x%05x", rec->row);
    }
  } else if (rec->col != 0) {
    dec_error(dec, "cmd %d carries column 0x%03x", rec->tap.cmd, rec->col);
  }
  if (!is_column(rec->tap.cmd) && rec->rowvalid) {
    dec_error(dec, "cmd %d carries rowvalid", rec->tap.cmd);
  }
  check_order(dec, rec->itime, PD_CLS_COMMAND, rec->subch, "command");
  dec->counts[PD_COUNT_COMMANDS]++;

  pd_recent_t *slot = &dec->recent[rec->subch][dec->recent_head[rec->subch]++ % PD_RECENT];
  slot->ts = rec->ts;
  slot->cmd = rec->tap.cmd;
  slot->rank = rec->tap.rank;

  if (dec->verbose > 0) {
    printf("[%s] cmd s%d %2d ap%d r%d bg%d b%d addr 0x%05x row 0x%05x rv%d ts 0x%llx\n", dec->name, rec->subch,
           rec->tap.cmd, rec->tap.ap, rec->tap.rank, rec->tap.bg, rec->tap.bank, rec->tap.addr, rec->row,
           rec->rowvalid, (unsigned long long)rec->ts);
  }
  match_command(dec, rec);
  if (dec->keep_commands) {
    queue_record(dec, rec);
  }
}

static void handle_gap(pd_dec_t *dec, const uint8_t *bytes, pd_record_t *rec)
{
  rec->kind = PD_KIND_GAP;
  rec->subch = bytes[1] & 7;
  rec->source = (bytes[1] >> 3) & 7;
  rec->count = (uint32_t)get_le(bytes + 2, 2);
  rec->first_ts = extend_ts(dec, get_le(bytes + 4, 6));
  rec->last_ts = extend_ts(dec, get_le(bytes + 10, 6));
  rec->ts = rec->first_ts;
  note_timestamp(dec, rec->first_ts);
  rec->itime = to_itime(dec, rec->first_ts);

  if (bytes[1] & 0xc0) {
    dec_error(dec, "gap where byte reserved bits set: 0x%02x", bytes[1]);
  }
  if (rec->source > 4) {
    dec_error(dec, "gap source %d", rec->source);
  }
  if (rec->count == 0) {
    dec_error(dec, "gap with count 0");
  }
  if (rec->subch >= dec->num_subch) {
    dec_error(dec, "gap on subchannel %d of a %d-subchannel build", rec->subch, dec->num_subch);
  }
  if (rec->count == 1 && rec->first_ts != rec->last_ts) {
    dec_error(dec, "gap of one record with first 0x%llx and last 0x%llx", (unsigned long long)rec->first_ts,
              (unsigned long long)rec->last_ts);
  }
  if (rec->source == 3) {
    /* A lost sequencer trigger record is reported at its place, which its timestamp does not give. */
    uint64_t place = rec->itime;
    if (dec->have_order && time_before(dec, place, dec->order_itime)) {
      place = dec->order_itime;
    }
    dec->seq_unsure = 1;
    check_order(dec, place, PD_CLS_GAP, rec->subch, "gap");
  } else {
    check_order(dec, rec->itime, PD_CLS_GAP, rec->subch, "gap");
  }
  dec->counts[PD_COUNT_GAPS]++;
  if (dec->verbose > 0) {
    printf("[%s] gap s%d src%d count %u first 0x%llx last 0x%llx\n", dec->name, rec->subch, rec->source,
           rec->count, (unsigned long long)rec->first_ts, (unsigned long long)rec->last_ts);
  }
  /* The first command stamped after the gap's first lost command has an absolute time. A run whose members
     precede the gap can still be written after the gap record, in the time form of its first member. */
  if (rec->source <= 1 && rec->subch < dec->num_subch) {
    int s = rec->subch;
    int n = dec->codec_gaps[s];
    /* the records of a split loss run share their first lost command */
    int repeated = n > 0 && !time_before(dec, dec->codec_gap_itime[s][n - 1], rec->itime);
    if (!repeated && n == PD_CODEC_GAPS) {
      /* a command past the last start needs an absolute time for the earlier ones already */
      dec->codec_gap_itime[s][n - 1] = rec->itime;
    } else if (!repeated) {
      dec->codec_gap_itime[s][n] = rec->itime;
      dec->codec_gaps[s] = n + 1;
    }
  }
  if (rec->source == 3) {
    for (int s = 0; s < PD_MAX_SUBCH; s++) {
      if (dec->codec_absolute[s] == 0) {
        dec->codec_absolute[s] = 2;
      }
    }
  }
  if (rec->source <= 1 && rec->subch < dec->num_subch) {
    dec->counts[PD_COUNT_GAP_LOST_CMDS] += rec->count;
    dec->counts[(rec->source ? PD_COUNT_TRACE_LOST0 : PD_COUNT_SKID_LOST0) + rec->subch] += rec->count;
    pd_gap_t *gap = vec_push(&dec->gaps[rec->subch], sizeof(pd_gap_t));
    memset(gap, 0, sizeof(*gap));
    gap->count = rec->count;
    gap->first_ts = rec->first_ts;
    gap->last_ts = rec->last_ts;
    gap->index = rec->index;
  } else {
    dec->counts[PD_COUNT_SIDE_LOST] += rec->count;
  }
  queue_record(dec, rec);
}

static void handle_time_load(pd_dec_t *dec, const uint8_t *bytes, pd_record_t *rec)
{
  rec->kind = PD_KIND_TIME_LOAD;
  rec->new_ts = get_le(bytes + 8, 8);
  rec->old_ts = get_le(bytes + 16, 8);
  rec->ts = rec->new_ts;
  for (int i = 1; i < 8; i++) {
    if (bytes[i]) {
      dec_error(dec, "time-load byte %d is 0x%02x", i, bytes[i]);
      break;
    }
  }
  if ((rec->new_ts | rec->old_ts) & ~dec->ts_mask) {
    dec_error(dec, "time-load value wider than TsWidth: new 0x%llx old 0x%llx", (unsigned long long)rec->new_ts,
              (unsigned long long)rec->old_ts);
  }
  rec->itime = to_itime(dec, rec->old_ts);
  if (dec->offset_absolute && (rec->itime & 7) != 0) {
    dec_error(dec, "time-load internal time %llu is not phase 0", (unsigned long long)rec->itime);
  }
  check_order(dec, rec->itime, PD_CLS_TIME_LOAD, 0, "time-load");
  dec->offset = (dec->offset + rec->new_ts - rec->old_ts) & dec->ts_mask;
  note_timestamp(dec, rec->new_ts & dec->ts_mask);
  for (int s = 0; s < PD_MAX_SUBCH; s++) {
    dec->codec_absolute[s] = 1;
  }
  dec->counts[PD_COUNT_TIME_LOADS]++;
  if (dec->verbose > 0) {
    printf("[%s] time-load new 0x%llx old 0x%llx\n", dec->name, (unsigned long long)rec->new_ts,
           (unsigned long long)rec->old_ts);
  }
  if (dec->sb) {
    match_side(dec, &dec->sb->loads, &dec->next_load, &dec->missing_loads, rec->new_ts, rec->old_ts, rec->itime,
               "time-load");
  }
  queue_record(dec, rec);
}

static int is_timing_rule(int rule)
{
  return rule >= 10 || rule <= 6;
}

static void handle_violation(pd_dec_t *dec, const uint8_t *bytes, pd_record_t *rec)
{
  rec->kind = PD_KIND_VIOLATION;
  rec->rule = bytes[1];
  rec->subch = bytes[2] & 7;
  rec->straddle = (bytes[2] >> 3) & 1;
  rec->tap.rank = bytes[2] >> 4;
  rec->tap.bg = bytes[3] & 7;
  rec->tap.bank = (bytes[3] >> 3) & 3;
  rec->others = get_le(bytes + 4, 8);
  rec->first_ts = extend_ts(dec, get_le(bytes + 12, 6));
  rec->second_ts = extend_ts(dec, get_le(bytes + 18, 6));
  rec->measured = (uint32_t)get_le(bytes + 24, 3);
  rec->programmed = (uint32_t)get_le(bytes + 27, 3);
  rec->first_cmd = bytes[30];
  rec->second_cmd = bytes[31];
  rec->ts = rec->second_ts;
  note_timestamp(dec, rec->second_ts);
  rec->itime = to_itime(dec, rec->second_ts);

  if (rec->rule >= PD_NUM_RULES) {
    dec_error(dec, "violation rule %d", rec->rule);
  }
  if (bytes[3] & 0xe0) {
    dec_error(dec, "violation bank byte reserved bits set: 0x%02x", bytes[3]);
  }
  if (rec->subch >= dec->num_subch) {
    dec_error(dec, "violation on subchannel %d of a %d-subchannel build", rec->subch, dec->num_subch);
  }
  if (rec->rule < PD_NUM_RULES && ((rec->others >> rec->rule) & 1u)) {
    dec_error(dec, "violation others mask holds its own rule %d", rec->rule);
  }
  if (rec->others >> PD_NUM_RULES) {
    dec_error(dec, "violation others mask 0x%llx names rules above 42", (unsigned long long)rec->others);
  }
  if (rec->first_cmd < PD_CMD_ACT || rec->first_cmd > PD_CMD_PDX) {
    dec_error(dec, "violation first_cmd %d", rec->first_cmd);
  }
  if (rec->second_cmd > PD_CMD_PDX || (rec->second_cmd == 0 && rec->rule != 7)) {
    dec_error(dec, "violation rule %d second_cmd %d", rec->rule, rec->second_cmd);
  }
  if (rec->rule < PD_NUM_RULES && is_timing_rule(rec->rule)) {
    uint64_t spacing = (rec->second_ts - rec->first_ts) & dec->ts_mask;
    uint64_t expect = spacing > PD_SPACING_MAX ? PD_SPACING_MAX : spacing;
    if (rec->measured != expect) {
      dec_error(dec, "violation rule %d measured %u, timestamps give %llu", rec->rule, rec->measured,
                (unsigned long long)expect);
    }
    if (rec->rule <= 6 && rec->programmed != 0) {
      dec_error(dec, "legality violation rule %d with programmed %u", rec->rule, rec->programmed);
    }
  }
  if (rec->second_cmd != 0 && rec->subch < dec->num_subch) {
    int seen = 0;
    for (int i = 0; i < PD_RECENT; i++) {
      const pd_recent_t *slot = &dec->recent[rec->subch][i];
      if (slot->cmd != 0 && slot->ts == rec->second_ts) {
        seen = 1;
        if (slot->cmd != rec->second_cmd || slot->rank != rec->tap.rank) {
          dec_error(dec, "violation names cmd %d rank %d at ts 0x%llx, the trace has cmd %d rank %d there",
                    rec->second_cmd, rec->tap.rank, (unsigned long long)rec->second_ts, slot->cmd, slot->rank);
        }
      }
    }
    if (!seen) {
      dec_warning(dec, "violation rule %d at ts 0x%llx has no recent command on subch %d", rec->rule,
                  (unsigned long long)rec->second_ts, rec->subch);
    }
  }
  check_order(dec, rec->itime, PD_CLS_VIOLATION, rec->subch, "violation");
  dec->counts[PD_COUNT_VIOLATIONS]++;
  if (dec->verbose > 0) {
    printf("[%s] violation rule %d s%d r%d bg%d b%d first 0x%llx second 0x%llx meas %u prog %u\n", dec->name,
           rec->rule, rec->subch, rec->tap.rank, rec->tap.bg, rec->tap.bank, (unsigned long long)rec->first_ts,
           (unsigned long long)rec->second_ts, rec->measured, rec->programmed);
  }
  queue_record(dec, rec);
}

static void handle_trigger(pd_dec_t *dec, const uint8_t *bytes, pd_record_t *rec)
{
  rec->kind = PD_KIND_TRIGGER;
  rec->source = bytes[1];
  rec->state = bytes[2];
  rec->branch = bytes[3];
  rec->target = bytes[10];
  rec->where = bytes[11];
  rec->ts = extend_ts(dec, get_le(bytes + 4, 6));
  note_timestamp(dec, rec->ts);
  rec->itime = to_itime(dec, rec->ts);
  if (rec->source > 2) {
    dec_error(dec, "trigger source %d", rec->source);
  }
  if (rec->source == 0 && (rec->state || rec->branch || rec->target || rec->where)) {
    dec_error(dec, "software trigger with state %d branch %d target %d where 0x%02x", rec->state, rec->branch,
              rec->target, rec->where);
  }
  if (rec->branch > 2) {
    dec_error(dec, "trigger branch %d", rec->branch);
  }
  if (rec->where & 0x78) {
    dec_error(dec, "trigger where byte 0x%02x", rec->where);
  }
  for (int i = 12; i < PD_TRIGGER_BYTES; i++) {
    if (bytes[i]) {
      dec_error(dec, "trigger byte %d is 0x%02x", i, bytes[i]);
      break;
    }
  }
  check_order(dec, rec->source == 0 ? rec->itime : seq_trigger_place(dec, rec->itime), PD_CLS_TRIGGER, 0,
              "trigger");
  dec->counts[PD_COUNT_TRIGGERS]++;
  if (dec->verbose > 0) {
    printf("[%s] trigger src%d state %d branch %d target %d where 0x%02x ts 0x%llx index %llu\n", dec->name,
           rec->source, rec->state, rec->branch, rec->target, rec->where, (unsigned long long)rec->ts,
           (unsigned long long)rec->index);
  }
  if (dec->sb && rec->source == 0) {
    match_side(dec, &dec->sb->triggers, &dec->next_trigger, &dec->missing_triggers, rec->ts, 0, rec->itime,
               "trigger");
  }
  queue_record(dec, rec);
}

static void handle_hotrow(pd_dec_t *dec, const uint8_t *bytes, pd_record_t *rec)
{
  rec->kind = PD_KIND_HOTROW;
  rec->subch = bytes[1] & 0x7;
  rec->inexact = (bytes[1] >> 3) & 1;
  rec->tap.subch = rec->subch;
  rec->tap.rank = bytes[1] >> 4;
  rec->tap.bg = bytes[2] & 0x7;
  rec->tap.bank = (bytes[2] >> 3) & 0x3;
  rec->entry = bytes[3];
  rec->row = (uint32_t)get_le(bytes + 4, 3);
  rec->count = (uint32_t)get_le(bytes + 7, 3);
  rec->ts = extend_ts(dec, get_le(bytes + 10, 6));
  note_timestamp(dec, rec->ts);
  rec->itime = to_itime(dec, rec->ts);
  if ((bytes[2] & 0xE0) || (bytes[3] & 0xC0) || (rec->row >> 18)) {
    dec_error(dec, "hot-row record with reserved bits set");
  }
  if (rec->count == 0) {
    dec_error(dec, "hot-row record of a free entry");
  }
  check_order(dec, rec->itime, PD_CLS_STATS, rec->subch, "hot-row");
  dec->counts[PD_COUNT_HOTROWS]++;
  if (dec->verbose > 0) {
    printf("[%s] hot-row s%d entry %d r%d bg%d b%d row 0x%x count %u ts 0x%llx\n", dec->name, rec->subch,
           rec->entry, rec->tap.rank, rec->tap.bg, rec->tap.bank, rec->row, rec->count,
           (unsigned long long)rec->ts);
  }
  queue_record(dec, rec);
}

static void handle_topk(pd_dec_t *dec, const uint8_t *bytes, pd_record_t *rec)
{
  rec->kind = PD_KIND_TOPK;
  rec->unit = bytes[1] & 1;
  rec->inexact = (bytes[1] >> 1) & 1;
  rec->entry = bytes[2];
  rec->entries = bytes[3];
  rec->value = (int64_t)(int32_t)(uint32_t)get_le(bytes + 4, 4);
  rec->tag = (uint32_t)get_le(bytes + 8, 4);
  rec->ts = extend_ts(dec, get_le(bytes + 12, 6));
  note_timestamp(dec, rec->ts);
  rec->itime = to_itime(dec, rec->ts);
  if (bytes[1] & 0xFC) {
    dec_error(dec, "top-k flags 0x%02x", bytes[1]);
  }
  if (rec->entry >= rec->entries) {
    dec_error(dec, "top-k entry %d of a report of %d", rec->entry, rec->entries);
  }
  for (int i = 18; i < PD_TOPK_BYTES; i++) {
    if (bytes[i]) {
      dec_error(dec, "top-k byte %d is 0x%02x", i, bytes[i]);
      break;
    }
  }
  check_order(dec, rec->itime, PD_CLS_STATS, 0, "top-k");
  dec->counts[PD_COUNT_TOPKS]++;
  if (dec->verbose > 0) {
    printf("[%s] top-k unit %d entry %d of %d value %lld tag 0x%x inexact %d ts 0x%llx\n", dec->name, rec->unit,
           rec->entry, rec->entries, (long long)rec->value, rec->tag, rec->inexact, (unsigned long long)rec->ts);
  }
  queue_record(dec, rec);
}

/* coded command records */

static void check_forms(pd_dec_t *dec, const pd_coded_t *coded, const pd_codec_ctx_t *before, int after_gap)
{
  int subch = coded->subch;
  int absolute = after_gap ? 1 : dec->codec_absolute[subch];
  uint64_t delta = coded->delta;
  if (absolute == 1 && coded->time_form != PD_TIME_ABSOLUTE) {
    dec_error(dec, "subch %d: delta time form %d where an absolute time is required", subch, coded->time_form);
  }
  if (absolute == 0 && coded->time_form == PD_TIME_ABSOLUTE && delta < 65536) {
    dec_error(dec, "subch %d: absolute time for a delta of %llu", subch, (unsigned long long)delta);
  }
  if (absolute != 1 && coded->time_form != PD_TIME_ABSOLUTE && coded->time_form != PD_TIME_REPEAT) {
    if (delta == before->d) {
      dec_error(dec, "subch %d: time form %d for a delta equal to D (%u), repeat is shorter", subch,
                coded->time_form, before->d);
    } else if (coded->time_form == PD_TIME_LONG && delta < 256) {
      dec_error(dec, "subch %d: long delta %llu, a short delta fits", subch, (unsigned long long)delta);
    }
  }
  const pd_coded_cmd_t *cmd = &coded->cmd[0];
  if (coded->kind == PD_CODED_COL && coded->row_form == PD_ROW_OMITTED &&
      cmd->tap.cmd == (before->write ? PD_CMD_WR : PD_CMD_RD) && cmd->tap.ap == before->ap &&
      (uint32_t)pd_codec_location(cmd->tap.rank, cmd->tap.bg, cmd->tap.bank) == before->location &&
      cmd->tap.addr == ((before->column + before->s) & 0x7ffu)) {
    dec_error(dec, "subch %d: COL record where NEXT applies (column 0x%03x)", subch, cmd->tap.addr);
  }
  if (coded->kind == PD_CODED_ACTF) {
    uint32_t row_delta = (cmd->row - before->r) & 0x3ffffu;
    if (row_delta < 32 || row_delta >= 0x40000 - 32) {
      dec_error(dec, "subch %d: ACTF for row delta 0x%05x, ACTN fits", subch, row_delta);
    }
  }
  if (coded->kind == PD_CODED_CMDF && cmd->tap.addr == 0) {
    dec_error(dec, "subch %d: CMDF with addr zero, CMDS fits", subch);
  }
}

static void handle_coded(pd_dec_t *dec, const uint8_t *bytes, size_t length, pd_record_t *base)
{
  int subch = bytes[0] & 7;
  if (subch >= dec->num_subch) {
    dec_error(dec, "coded record on subchannel %d of a %d-subchannel build", subch, dec->num_subch);
    return;
  }
  if (!dec->codec_known[subch]) {
    dec_error(dec, "coded record of subchannel %d before its context is known", subch);
    return;
  }
  pd_codec_ctx_t before = dec->codec_ctx[subch];
  pd_coded_t coded;
  char message[96];
  if (pd_codec_decode(bytes, &dec->codec_ctx[subch], &dec->codec_rows[subch], dec->ts_width, dec->have_ref,
                      dec->ts_ref, &coded, message, sizeof(message)) != 0) {
    dec_error(dec, "coded record 0x%02x of subch %d: %s", bytes[0], subch, message);
    return;
  }
  uint64_t first_itime = to_itime(dec, coded.cmd[0].ts);
  int after_gap = 0;
  while (after_gap < dec->codec_gaps[subch] && time_before(dec, dec->codec_gap_itime[subch][after_gap], first_itime)) {
    after_gap++;
  }
  check_forms(dec, &coded, &before, after_gap > 0);
  dec->codec_absolute[subch] = 0;
  dec->codec_gaps[subch] -= after_gap;
  memmove(dec->codec_gap_itime[subch], dec->codec_gap_itime[subch] + after_gap,
          (size_t)dec->codec_gaps[subch] * sizeof(uint64_t));
  dec->counts[PD_COUNT_CODED_BYTES0 + subch] += length;
  dec->counts[PD_COUNT_CODED_CMDS0 + subch] += (uint64_t)coded.count;
  dec->counts[PD_COUNT_CODED_RECORDS]++;
  if (coded.kind == PD_CODED_RUN) {
    dec->counts[PD_COUNT_RUNS]++;
  }

  /* A refresh run is placed at its close, between its last member and its
     due time, so records of other sources may come between them. */
  const pd_coded_cmd_t *last = &coded.cmd[coded.count - 1];
  note_timestamp(dec, last->ts);
  int run = coded.kind == PD_CODED_RUN || (coded.kind == PD_CODED_CMDS && pd_codec_is_refresh(&coded.cmd[0].tap));
  if (run) {
    uint64_t spacing = coded.count > 1 ? ((coded.cmd[1].ts - coded.cmd[0].ts) & dec->ts_mask) : PD_RUN_SPACING_MAX;
    check_run_order(dec, to_itime(dec, last->ts), spacing, subch);
  } else {
    check_order(dec, to_itime(dec, coded.cmd[0].ts), PD_CLS_COMMAND, subch, "coded command");
  }
  for (int k = 0; k < coded.count; k++) {
    const pd_coded_cmd_t *cmd = &coded.cmd[k];
    pd_record_t rec = *base;
    rec.kind = PD_KIND_COMMAND;
    rec.subch = subch;
    rec.tap = cmd->tap;
    rec.ts = cmd->ts;
    rec.itime = to_itime(dec, cmd->ts);
    rec.row = cmd->row;
    rec.rowvalid = cmd->rowvalid;
    rec.inexact = !cmd->row_available;
    if (!cmd->row_available) {
      dec->counts[PD_COUNT_ROWS_UNAVAILABLE]++;
      if (dec->at_capture_start) {
        dec_error(dec, "subch %d: omitted row for rank %d bg %d bank %d, which the trace has not given", subch,
                  cmd->tap.rank, cmd->tap.bg, cmd->tap.bank);
      }
    }
    dec->counts[PD_COUNT_COMMANDS]++;
    pd_recent_t *slot = &dec->recent[subch][dec->recent_head[subch]++ % PD_RECENT];
    slot->ts = rec.ts;
    slot->cmd = rec.tap.cmd;
    slot->rank = rec.tap.rank;
    if (dec->verbose > 0) {
      printf("[%s] coded kind %d time %d s%d %2d ap%d r%d bg%d b%d addr 0x%05x row 0x%05x rv%d%s ts 0x%llx\n",
             dec->name, coded.kind, coded.time_form, subch, rec.tap.cmd, rec.tap.ap, rec.tap.rank, rec.tap.bg,
             rec.tap.bank, rec.tap.addr, rec.row, rec.rowvalid, cmd->row_available ? "" : " (row not available)",
             (unsigned long long)rec.ts);
    }
    dec->in_run = run;
    match_command(dec, &rec);
    dec->in_run = 0;
    if (dec->keep_commands) {
      queue_record(dec, &rec);
    }
  }
}

static size_t record_length(int first_byte)
{
  int code = first_byte & 0x1f;
  if (in_table(code) || code == PD_RAW_ESCAPE) {
    return PD_RAW_BYTES;
  }
  switch (first_byte) {
  case PD_KIND_GAP:
    return PD_GAP_BYTES;
  case PD_KIND_TIME_LOAD:
    return PD_TIME_LOAD_BYTES;
  case PD_KIND_VIOLATION:
    return PD_VIOLATION_BYTES;
  case PD_KIND_TRIGGER:
    return PD_TRIGGER_BYTES;
  case PD_KIND_HOTROW:
    return PD_HOTROW_BYTES;
  case PD_KIND_TOPK:
    return PD_TOPK_BYTES;
  default:
    return 0;
  }
}

/* block parser */

static uint64_t block_line_of(const pd_dec_t *dec, size_t offset)
{
  uint64_t block_first = dec->lines - dec->fill / PD_LINE_BYTES;
  return block_first + offset / PD_LINE_BYTES;
}

static void parse_block(pd_dec_t *dec)
{
  while (dec->pos < dec->fill) {
    if (dec->lost) {
      dec->pos = dec->fill;
      break;
    }
    const uint8_t *bytes = dec->block + dec->pos;
    uint64_t line = block_line_of(dec, dec->pos);
    if (dec->pos == 0) {
      if (bytes[0] != PD_KIND_SYNC) {
        dec_error(dec, "block starts with byte 0x%02x, not a sync record", bytes[0]);
        dec->lost = 1;
        continue;
      }
      if (dec->fill < PD_SYNC_BYTES) {
        break;
      }
      size_t length = PD_SYNC_BYTES + (size_t)get_le(bytes + 2, 2);
      if (length > PD_BLOCK_BYTES) {
        dec_error(dec, "sync ctxlen %zu runs past the block", length - PD_SYNC_BYTES);
        dec->lost = 1;
        continue;
      }
      if (dec->fill < length) {
        break;
      }
      handle_sync(dec, bytes, line);
      dec->pos = length;
      continue;
    }
    if (bytes[0] == PD_KIND_PAD) {
      if (!dec->in_padding) {
        dec->in_padding = 1;
        dec->pad_start = dec->pos;
      }
      dec->counts[PD_COUNT_PAD_BYTES]++;
      dec->pos++;
      continue;
    }
    /* the drain's idle timeout pads the open line to its end, and only there may
       a record follow padding inside a block */
    if (dec->in_padding) {
      if (!dec->line_pad || dec->pos % PD_LINE_BYTES != 0) {
        dec_error(dec, "record after %zu padding bytes inside block %u", dec->pos - dec->pad_start,
                  dec->seq_expect ? dec->seq_expect - 1 : 0);
      }
      dec->in_padding = 0;
    }
    if (bytes[0] == PD_KIND_SYNC) {
      dec_error(dec, "sync record inside a block");
      dec->lost = 1;
      continue;
    }
    int coded = dec->codec && (bytes[0] >> 5) != 0;
    size_t length = coded ? pd_codec_length(bytes, dec->fill - dec->pos) : record_length(bytes[0]);
    if (coded && length == 0) {
      if (dec->fill == PD_BLOCK_BYTES) {
        dec_error(dec, "coded record straddles the block end");
        dec->lost = 1;
        continue;
      }
      break;
    }
    if (dec->codec && !coded && length == PD_RAW_BYTES) {
      dec_error(dec, "raw command record 0x%02x with the codec on", bytes[0]);
      dec->lost = 1;
      continue;
    }
    if (length == 0) {
      dec_error(dec, "unknown record kind 0x%02x, skipping to the next block", bytes[0]);
      dec->lost = 1;
      continue;
    }
    if (dec->pos + length > PD_BLOCK_BYTES) {
      dec_error(dec, "record of %zu bytes straddles the block end", length);
      dec->lost = 1;
      continue;
    }
    if (dec->pos + length > dec->fill) {
      break;
    }
    if (dec->prev_pad_pending) {
      if (length <= dec->prev_pad_len) {
        dec_warning(dec, "block %u ended in %zu padding bytes, the next record has %zu", dec->prev_pad_seq,
                    dec->prev_pad_len, length);
      }
      dec->prev_pad_pending = 0;
    }
    pd_record_t rec;
    memset(&rec, 0, sizeof(rec));
    rec.index = dec->rec_count;
    rec.line = line;
    if (coded) {
      handle_coded(dec, bytes, length, &rec);
    } else if (length == PD_RAW_BYTES) {
      handle_command(dec, bytes, &rec);
    } else if (bytes[0] == PD_KIND_GAP) {
      handle_gap(dec, bytes, &rec);
    } else if (bytes[0] == PD_KIND_TIME_LOAD) {
      handle_time_load(dec, bytes, &rec);
    } else if (bytes[0] == PD_KIND_VIOLATION) {
      handle_violation(dec, bytes, &rec);
    } else if (bytes[0] == PD_KIND_HOTROW) {
      handle_hotrow(dec, bytes, &rec);
    } else if (bytes[0] == PD_KIND_TOPK) {
      handle_topk(dec, bytes, &rec);
    } else {
      handle_trigger(dec, bytes, &rec);
    }
    dec->rec_count++;
    dec->counts[PD_COUNT_RECORDS]++;
    dec->saw_record_in_block = 1;
    dec->pos += length;
  }
}

static void close_block(pd_dec_t *dec)
{
  if (dec->lost) {
    dec->resync = 1;
  }
  if (dec->in_padding) {
    dec->prev_pad_pending = 1;
    dec->prev_pad_len = PD_BLOCK_BYTES - dec->pad_start;
    dec->prev_pad_seq = dec->seq_expect ? dec->seq_expect - 1 : 0;
  } else {
    dec->prev_pad_pending = 0;
  }
  dec->fill = 0;
  dec->pos = 0;
  dec->lost = 0;
  dec->in_padding = 0;
  dec->saw_record_in_block = 0;
}

int pd_dec_feed_line(pd_dec_t *dec, const uint8_t line[PD_LINE_BYTES])
{
  int before = dec->errors;
  if (dec->ended) {
    dec_error(dec, "line after the end of the trace");
    return dec->errors - before;
  }
  memcpy(dec->block + dec->fill, line, PD_LINE_BYTES);
  dec->fill += PD_LINE_BYTES;
  dec->lines++;
  dec->counts[PD_COUNT_LINES]++;
  parse_block(dec);
  if (dec->fill == PD_BLOCK_BYTES) {
    close_block(dec);
  }
  return dec->errors - before;
}

int pd_dec_feed_tail(pd_dec_t *dec, const uint8_t line[PD_LINE_BYTES])
{
  int before = dec->errors;
  pd_dec_feed_line(dec, line);
  if (dec->fill != 0 && dec->pos < dec->fill && !dec->lost) {
    dec_error(dec, "record cut off at the end of the trace (%zu bytes left)", dec->fill - dec->pos);
  }
  dec->ended = 1;
  return dec->errors - before;
}

/* gap accounting at the end */

static int key_before(uint64_t itime_a, int subch_a, uint64_t itime_b, int subch_b)
{
  return itime_a < itime_b || (itime_a == itime_b && subch_a < subch_b);
}

static size_t find_free(size_t *next_free, size_t i)
{
  size_t root = i;
  while (next_free[root] != root) {
    root = next_free[root];
  }
  while (next_free[i] != root) {
    size_t up = next_free[i];
    next_free[i] = root;
    i = up;
  }
  return root;
}

static void claim(size_t *next_free, size_t i)
{
  next_free[i] = i + 1;
}

static int compare_gap_last(const void *a, const void *b)
{
  const pd_gap_t *ga = *(pd_gap_t *const *)a;
  const pd_gap_t *gb = *(pd_gap_t *const *)b;
  if (ga->last != gb->last) {
    return ga->last < gb->last ? -1 : 1;
  }
  return ga->first < gb->first ? -1 : (ga->first > gb->first);
}

static void account_subch(pd_dec_t *dec, int subch, int head_open, int tail_open)
{
  pd_sb_t *sb = dec->sb;
  pd_vec_t *log = &sb->cmd[subch];
  pd_vec_t *missing = &dec->missing[subch];
  for (size_t i = dec->next_cmd[subch]; i < log->count; i++) {
    size_t *slot = vec_push(missing, sizeof(size_t));
    *slot = i;
  }
  dec->next_cmd[subch] = log->count;

  size_t count = missing->count;
  size_t *index = missing->count ? (size_t *)missing->data : NULL;
  size_t *next_free = malloc((count + 1) * sizeof(size_t));
  uint8_t *endpoint = calloc(count + 1, 1);
  size_t ngaps = dec->gaps[subch].count;
  pd_gap_t **order = malloc((ngaps + 1) * sizeof(pd_gap_t *));
  if (!next_free || !endpoint || !order) {
    fprintf(stderr, "pd_trace_model: out of memory\n");
    abort();
  }
  for (size_t i = 0; i <= count; i++) {
    next_free[i] = i;
  }

  /* endpoints of every gap */
  size_t placed = 0;
  size_t scan_from = 0;
  for (size_t g = 0; g < ngaps; g++) {
    pd_gap_t *gap = &VEC_AT(dec->gaps[subch], pd_gap_t, g);
    uint64_t first = gap->first_ts & PD_M48;
    uint64_t last = gap->last_ts & PD_M48;
    size_t i = count;
    for (size_t k = scan_from; k < count; k++) {
      const pd_exp_t *entry = &VEC_AT(*log, pd_exp_t, index[k]);
      if (!endpoint[k] && find_free(next_free, k) == k && (entry->ts & PD_M48) == first) {
        i = k;
        break;
      }
    }
    if (i == count) {
      dec_error(dec, "gap (subch %d, count %u, first 0x%llx) matches no lost command", subch, gap->count,
                (unsigned long long)gap->first_ts);
      continue;
    }
    size_t j = count;
    if (gap->count == 1) {
      j = i;
    } else {
      for (size_t k = i + 1; k < count; k++) {
        const pd_exp_t *entry = &VEC_AT(*log, pd_exp_t, index[k]);
        if (!endpoint[k] && find_free(next_free, k) == k && (entry->ts & PD_M48) == last) {
          j = k;
          break;
        }
      }
    }
    if (j == count) {
      dec_error(dec, "gap (subch %d, count %u, last 0x%llx) matches no lost command after its first", subch,
                gap->count, (unsigned long long)gap->last_ts);
      continue;
    }
    scan_from = i;
    endpoint[i] = 1;
    endpoint[j] = 1;
    claim(next_free, i);
    if (j != i) {
      claim(next_free, j);
    }
    gap->first = i;
    gap->last = j;
    gap->demand = gap->count - (i == j ? 1u : 2u);
    if (gap->count >= 2 && gap->demand > j - i - 1) {
      dec_error(dec, "gap (subch %d) counts %u records, only %zu lost commands lie between its first and last",
                subch, gap->count, j - i + 1);
      gap->demand = j - i - 1;
    }
    order[placed++] = gap;
  }

  /* interior claims, earliest deadline first */
  qsort(order, placed, sizeof(pd_gap_t *), compare_gap_last);
  for (size_t g = 0; g < placed; g++) {
    pd_gap_t *gap = order[g];
    size_t need = gap->demand;
    size_t k = gap->first + 1;
    while (need > 0) {
      k = find_free(next_free, k);
      if (k >= gap->last) {
        break;
      }
      claim(next_free, k);
      need--;
      k++;
    }
    if (need > 0) {
      dec_error(dec, "gap (subch %d, count %u, first 0x%llx) has %zu records it cannot account for", subch,
                gap->count, (unsigned long long)gap->first_ts, need);
    }
  }

  /* whatever is left was lost silently */
  size_t silent = 0;
  for (size_t k = 0; k < count; k++) {
    if (find_free(next_free, k) != k) {
      continue;
    }
    const pd_exp_t *entry = &VEC_AT(*log, pd_exp_t, index[k]);
    if (entry->optional) {
      continue;
    }
    if (head_open && (!dec->have_first_key || key_before(entry->itime, subch, dec->first_itime, dec->first_subch))) {
      continue;
    }
    if (tail_open && (!dec->have_last_key || key_before(dec->last_itime, dec->last_subch, entry->itime, subch))) {
      continue;
    }
    silent++;
    dec->counts[PD_COUNT_MISSING]++;
    if (silent <= 8) {
      pd_tap_cmd_t tap;
      key_tap(entry->key, &tap);
      dec_error(dec, "command lost without a gap: subch %d cmd %d rank %d bg %d bank %d addr 0x%05x itime %llu ts 0x%llx",
                subch, tap.cmd, tap.rank, tap.bg, tap.bank, tap.addr, (unsigned long long)entry->itime,
                (unsigned long long)entry->ts);
    }
  }
  if (silent > 8) {
    dec_error(dec, "%zu commands of subch %d lost without a gap in all", silent, subch);
  }
  free(next_free);
  free(endpoint);
  free(order);
}

static void account_side(pd_dec_t *dec, pd_vec_t *log, size_t *next, pd_vec_t *missing, int head_open,
                         int tail_open, const char *what)
{
  for (size_t i = *next; i < log->count; i++) {
    size_t *slot = vec_push(missing, sizeof(size_t));
    *slot = i;
  }
  *next = log->count;
  for (size_t k = 0; k < missing->count; k++) {
    const pd_side_t *entry = &VEC_AT(*log, pd_side_t, VEC_AT(*missing, size_t, k));
    if (entry->optional) {
      continue;
    }
    if (head_open && (!dec->have_first_key || entry->itime < dec->first_itime)) {
      continue;
    }
    if (tail_open && (!dec->have_last_key || entry->itime > dec->last_itime)) {
      continue;
    }
    dec_error(dec, "%s at internal time %llu (0x%llx) missing from the trace", what, (unsigned long long)entry->itime,
              (unsigned long long)entry->a);
  }
}

int pd_dec_finish(pd_dec_t *dec, int head_open, int tail_open)
{
  int before = dec->errors;
  if (dec->finished) {
    return 0;
  }
  dec->finished = 1;
  if (dec->fill != 0 && dec->pos < dec->fill && !dec->lost) {
    dec_error(dec, "record cut off at the end of the trace (%zu bytes left)", dec->fill - dec->pos);
  }
  if (!dec->sb || dec->gave_up) {
    return dec->errors - before;
  }
  for (int s = 0; s < dec->num_subch; s++) {
    account_subch(dec, s, head_open, tail_open);
  }
  for (int s = dec->num_subch; s < PD_MAX_SUBCH; s++) {
    if (dec->sb->cmd[s].count) {
      dec_error(dec, "%zu commands expected on subchannel %d, outside the build", dec->sb->cmd[s].count, s);
    }
  }
  account_side(dec, &dec->sb->loads, &dec->next_load, &dec->missing_loads, head_open, tail_open, "time load");
  account_side(dec, &dec->sb->triggers, &dec->next_trigger, &dec->missing_triggers, head_open, tail_open,
               "software trigger");
  return dec->errors - before;
}

int pd_dec_pop(pd_dec_t *dec, pd_record_t *rec)
{
  if (dec->queue_head >= dec->queue.count) {
    if (dec->queue.count) {
      vec_free(&dec->queue);
      dec->queue_head = 0;
    }
    return 0;
  }
  *rec = VEC_AT(dec->queue, pd_record_t, dec->queue_head);
  dec->queue_head++;
  return 1;
}

uint64_t pd_dec_count(const pd_dec_t *dec, int which)
{
  if (which == PD_COUNT_ERRORS) {
    return (uint64_t)dec->errors;
  }
  if (which == PD_COUNT_WARNINGS) {
    return (uint64_t)dec->warnings;
  }
  if (which < 0 || which >= PD_COUNT_NUM) {
    return 0;
  }
  return dec->counts[which];
}

int pd_dec_errors(const pd_dec_t *dec)
{
  return dec->errors;
}

uint64_t pd_dec_offset(const pd_dec_t *dec)
{
  return dec->offset;
}

int64_t pd_dec_block_of(const pd_dec_t *dec, uint64_t index)
{
  int64_t found = -1;
  for (size_t i = 0; i < dec->blocks.count; i++) {
    const pd_block_t *block = &VEC_AT(dec->blocks, pd_block_t, i);
    if (block->count <= index) {
      found = block->seq;
    }
  }
  return found;
}

int64_t pd_dec_block_count(const pd_dec_t *dec, uint32_t seq)
{
  for (size_t i = 0; i < dec->blocks.count; i++) {
    const pd_block_t *block = &VEC_AT(dec->blocks, pd_block_t, i);
    if (block->seq == seq) {
      return (int64_t)block->count;
    }
  }
  return -1;
}

void pd_dec_report(const pd_dec_t *dec)
{
  printf("[%s] lines %llu blocks %llu records %llu commands %llu matched %llu gaps %llu (lost %llu) loads %llu "
         "violations %llu triggers %llu padding %llu errors %d warnings %d\n",
         dec->name, (unsigned long long)dec->counts[PD_COUNT_LINES], (unsigned long long)dec->counts[PD_COUNT_BLOCKS],
         (unsigned long long)dec->counts[PD_COUNT_RECORDS], (unsigned long long)dec->counts[PD_COUNT_COMMANDS],
         (unsigned long long)dec->counts[PD_COUNT_MATCHED], (unsigned long long)dec->counts[PD_COUNT_GAPS],
         (unsigned long long)dec->counts[PD_COUNT_GAP_LOST_CMDS], (unsigned long long)dec->counts[PD_COUNT_TIME_LOADS],
         (unsigned long long)dec->counts[PD_COUNT_VIOLATIONS], (unsigned long long)dec->counts[PD_COUNT_TRIGGERS],
         (unsigned long long)dec->counts[PD_COUNT_PAD_BYTES], dec->errors, dec->warnings);
  fflush(stdout);
}

/* encoders */

size_t pd_enc_raw(uint8_t *out, const pd_tap_cmd_t *tap, uint32_t row, int rowvalid, uint64_t ts)
{
  int code = tap->cmd & 0x1f;
  memset(out, 0, PD_RAW_BYTES);
  put_bits(out, 0, 5, (uint64_t)(in_table(code) ? code : PD_RAW_ESCAPE));
  put_bits(out, 5, 1, (uint64_t)tap->ap);
  put_bits(out, 6, 3, (uint64_t)tap->subch);
  put_bits(out, 9, 4, (uint64_t)tap->rank);
  put_bits(out, 13, 3, (uint64_t)tap->bg);
  put_bits(out, 16, 2, (uint64_t)tap->bank);
  if (is_column(code)) {
    put_bits(out, 18, 18, rowvalid ? row : 0);
    put_bits(out, 36, 11, tap->addr & 0x7ff);
  } else {
    put_bits(out, 18, 18, tap->addr & 0x3ffff);
    if (!in_table(code)) {
      put_bits(out, 36, 11, (uint64_t)code);
    }
  }
  put_bits(out, 47, 48, ts & PD_M48);
  put_bits(out, 95, 1, (uint64_t)(rowvalid ? 1 : 0));
  return PD_RAW_BYTES;
}

size_t pd_enc_sync(uint8_t *out, int flags, uint32_t seq, uint64_t ts, uint64_t count)
{
  memset(out, 0, PD_SYNC_BYTES);
  out[0] = PD_KIND_SYNC;
  out[1] = (uint8_t)flags;
  put_le(out + 4, seq, 4);
  put_le(out + 8, ts, 8);
  put_le(out + 16, count, 8);
  return PD_SYNC_BYTES;
}

size_t pd_enc_gap(uint8_t *out, int subch, int source, uint32_t count, uint64_t first, uint64_t last)
{
  memset(out, 0, PD_GAP_BYTES);
  out[0] = PD_KIND_GAP;
  out[1] = (uint8_t)((subch & 7) | ((source & 7) << 3));
  put_le(out + 2, count, 2);
  put_le(out + 4, first & PD_M48, 6);
  put_le(out + 10, last & PD_M48, 6);
  return PD_GAP_BYTES;
}

size_t pd_enc_time_load(uint8_t *out, uint64_t new_ts, uint64_t old_ts)
{
  memset(out, 0, PD_TIME_LOAD_BYTES);
  out[0] = PD_KIND_TIME_LOAD;
  put_le(out + 8, new_ts, 8);
  put_le(out + 16, old_ts, 8);
  return PD_TIME_LOAD_BYTES;
}

size_t pd_enc_trigger(uint8_t *out, int source, int state, int branch, uint64_t ts)
{
  memset(out, 0, PD_TRIGGER_BYTES);
  out[0] = PD_KIND_TRIGGER;
  out[1] = (uint8_t)source;
  out[2] = (uint8_t)state;
  out[3] = (uint8_t)branch;
  put_le(out + 4, ts & PD_M48, 6);
  return PD_TRIGGER_BYTES;
}

size_t pd_enc_violation(uint8_t *out, const pd_record_t *rec)
{
  memset(out, 0, PD_VIOLATION_BYTES);
  out[0] = PD_KIND_VIOLATION;
  out[1] = (uint8_t)rec->rule;
  out[2] = (uint8_t)((rec->subch & 7) | ((rec->straddle & 1) << 3) | ((rec->tap.rank & 0xf) << 4));
  out[3] = (uint8_t)((rec->tap.bg & 7) | ((rec->tap.bank & 3) << 3));
  put_le(out + 4, rec->others, 8);
  put_le(out + 12, rec->first_ts & PD_M48, 6);
  put_le(out + 18, rec->second_ts & PD_M48, 6);
  put_le(out + 24, rec->measured, 3);
  put_le(out + 27, rec->programmed, 3);
  out[30] = (uint8_t)rec->first_cmd;
  out[31] = (uint8_t)rec->second_cmd;
  return PD_VIOLATION_BYTES;
}

/* DPI */

void *pd_dpi_sb_new(int num_subch, int ts_width)
{
  return pd_sb_create(num_subch, ts_width);
}

void pd_dpi_sb_reset(void *sb)
{
  pd_sb_reset(sb);
}

void pd_dpi_sb_cmd(void *sb, int subch, int cmd, int ap, int rank, int bg, int bank, int addr, uint64_t itime,
                   uint64_t ts, int optional)
{
  pd_tap_cmd_t tap;
  tap.subch = subch;
  tap.cmd = cmd;
  tap.ap = ap;
  tap.rank = rank;
  tap.bg = bg;
  tap.bank = bank;
  tap.addr = (uint32_t)addr;
  pd_sb_add_command(sb, &tap, itime, ts, optional);
}

void pd_dpi_sb_load(void *sb, uint64_t itime, uint64_t new_ts, uint64_t old_ts, int optional)
{
  pd_sb_add_load(sb, itime, new_ts, old_ts, optional);
}

void pd_dpi_sb_trigger(void *sb, uint64_t itime, uint64_t ts, int optional)
{
  pd_sb_add_trigger(sb, itime, ts, optional);
}

void *pd_dpi_dec_new(void *sb, int num_subch, int ts_width, const char *name)
{
  return pd_dec_create(sb, num_subch, ts_width, name);
}

void pd_dpi_dec_begin(void *dec, int at_capture_start, int offset_known, uint64_t offset)
{
  pd_dec_begin(dec, at_capture_start, offset_known, offset);
}

void pd_dpi_dec_reference(void *dec, uint64_t ts)
{
  pd_dec_set_reference(dec, ts);
}

void pd_dpi_dec_verbose(void *dec, int verbose)
{
  pd_dec_set_verbose(dec, verbose);
}

void pd_dpi_dec_codec(void *dec, int codec)
{
  pd_dec_set_codec(dec, codec);
}

void pd_dpi_dec_keep(void *dec, int keep)
{
  pd_dec_keep_commands(dec, keep);
}

void pd_dpi_dec_line_pad(void *dec, int allow)
{
  pd_dec_allow_line_pad(dec, allow);
}

void pd_dpi_dec_free(void *dec)
{
  pd_dec_destroy(dec);
}

static void words_to_bytes(const uint32_t *words, uint8_t *bytes)
{
  for (int w = 0; w < PD_LINE_BYTES / 4; w++) {
    put_le(bytes + 4 * w, words[w], 4);
  }
}

int pd_dpi_dec_line(void *dec, const uint32_t *line)
{
  uint8_t bytes[PD_LINE_BYTES];
  words_to_bytes(line, bytes);
  return pd_dec_feed_line(dec, bytes);
}

int pd_dpi_dec_tail(void *dec, const uint32_t *line)
{
  uint8_t bytes[PD_LINE_BYTES];
  words_to_bytes(line, bytes);
  return pd_dec_feed_tail(dec, bytes);
}

int pd_dpi_dec_finish(void *dec, int head_open, int tail_open)
{
  return pd_dec_finish(dec, head_open, tail_open);
}

int pd_dpi_dec_pop(void *dec, int *kind, int *subch, uint64_t *index, uint64_t *line, uint64_t *ts,
                   uint64_t *field_a, uint64_t *field_b, uint64_t *field_c)
{
  pd_record_t rec;
  if (!pd_dec_pop(dec, &rec)) {
    return 0;
  }
  *kind = rec.kind;
  *subch = rec.subch;
  *index = rec.index;
  *line = rec.line;
  *ts = rec.ts;
  *field_a = 0;
  *field_b = 0;
  *field_c = rec.itime;
  switch (rec.kind) {
  case PD_KIND_COMMAND:
    *field_a = tap_key(&rec.tap);
    *field_b = (uint64_t)rec.row | ((uint64_t)rec.rowvalid << 32) | ((uint64_t)rec.inexact << 33);
    break;
  case PD_KIND_SYNC:
    *field_a = rec.seq;
    *field_b = rec.rec_count;
    *field_c = (uint64_t)rec.flags | ((uint64_t)rec.ctxlen << 8);
    break;
  case PD_KIND_GAP:
    *field_a = (uint64_t)rec.source | ((uint64_t)rec.count << 8);
    *field_b = rec.last_ts;
    break;
  case PD_KIND_TIME_LOAD:
    *field_a = rec.old_ts;
    break;
  case PD_KIND_VIOLATION:
    *field_a = (uint64_t)rec.rule | ((uint64_t)rec.straddle << 8) | ((uint64_t)rec.tap.rank << 16) |
               ((uint64_t)rec.tap.bg << 24) | ((uint64_t)rec.tap.bank << 32) | ((uint64_t)rec.first_cmd << 40) |
               ((uint64_t)rec.second_cmd << 48);
    *field_b = rec.first_ts;
    *field_c = (uint64_t)rec.measured | ((uint64_t)rec.programmed << 32);
    break;
  case PD_KIND_TRIGGER:
    *field_a = (uint64_t)rec.source | ((uint64_t)rec.state << 8) | ((uint64_t)rec.branch << 16) |
               ((uint64_t)rec.target << 24) | ((uint64_t)rec.where << 32);
    break;
  case PD_KIND_HOTROW:
    *field_a = (uint64_t)rec.entry | ((uint64_t)rec.inexact << 8) | ((uint64_t)rec.tap.rank << 16) |
               ((uint64_t)rec.tap.bg << 24) | ((uint64_t)rec.tap.bank << 32);
    *field_b = (uint64_t)rec.row | ((uint64_t)rec.count << 32);
    break;
  case PD_KIND_TOPK:
    *field_a = (uint64_t)rec.unit | ((uint64_t)rec.inexact << 1) | ((uint64_t)rec.entry << 8) |
               ((uint64_t)rec.entries << 16) | ((uint64_t)rec.tag << 32);
    *field_b = (uint64_t)rec.value;
    break;
  default:
    break;
  }
  return 1;
}

uint64_t pd_dpi_dec_count(void *dec, int which)
{
  return pd_dec_count(dec, which);
}

int pd_dpi_dec_errors(void *dec)
{
  return pd_dec_errors(dec);
}

void pd_dpi_dec_report(void *dec)
{
  pd_dec_report(dec);
}

int64_t pd_dpi_dec_block_of(void *dec, uint64_t index)
{
  return pd_dec_block_of(dec, index);
}

int64_t pd_dpi_dec_block_count(void *dec, uint64_t seq)
{
  return pd_dec_block_count(dec, (uint32_t)seq);
}
