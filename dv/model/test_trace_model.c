#include "pd_trace_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "test_check.h"

/* a packer of hand-built streams */

typedef struct {
  uint8_t *bytes;
  size_t length;
  size_t capacity;
  uint32_t seq;
  uint64_t count;
  uint64_t last_ts;
  int flags;
  int bad_seq_at;
  int bad_count_at;
} stream_t;

static void stream_init(stream_t *stream, int num_subch, int wide)
{
  memset(stream, 0, sizeof(*stream));
  stream->capacity = 1u << 20;
  stream->bytes = calloc(stream->capacity, 1);
  stream->flags = ((num_subch - 1) << 1) | (wide ? 0x10 : 0);
  stream->bad_seq_at = -1;
  stream->bad_count_at = -1;
}

static void stream_free(stream_t *stream)
{
  free(stream->bytes);
}

static void stream_grow(stream_t *stream, size_t extra)
{
  while (stream->length + extra > stream->capacity) {
    stream->capacity *= 2;
    stream->bytes = realloc(stream->bytes, stream->capacity);
    memset(stream->bytes + stream->capacity / 2, 0, stream->capacity / 2);
  }
}

static void stream_sync(stream_t *stream)
{
  uint32_t seq = stream->seq;
  uint64_t count = stream->count;
  if ((int)seq == stream->bad_seq_at) {
    seq += 5;
  }
  if ((int)seq == stream->bad_count_at) {
    count += 1;
  }
  stream_grow(stream, PD_SYNC_BYTES);
  stream->length += pd_enc_sync(stream->bytes + stream->length, stream->flags, seq, stream->last_ts, count);
  stream->seq++;
}

static void stream_put(stream_t *stream, const uint8_t *record, size_t size, uint64_t ts)
{
  size_t in_block = stream->length % PD_BLOCK_BYTES;
  if (in_block + size > PD_BLOCK_BYTES) {
    size_t pad = PD_BLOCK_BYTES - in_block;
    stream_grow(stream, pad);
    memset(stream->bytes + stream->length, 0, pad);
    stream->length += pad;
    in_block = 0;
  }
  if (in_block == 0) {
    stream_sync(stream);
  }
  stream_grow(stream, size);
  memcpy(stream->bytes + stream->length, record, size);
  stream->length += size;
  stream->count++;
  stream->last_ts = ts;
}

static void stream_raw(stream_t *stream, const pd_tap_cmd_t *tap, uint64_t ts)
{
  uint8_t record[PD_RAW_BYTES];
  pd_enc_raw(record, tap, 0, 0, ts);
  stream_put(stream, record, sizeof(record), ts);
}

static size_t stream_lines(const stream_t *stream)
{
  return (stream->length + PD_LINE_BYTES - 1) / PD_LINE_BYTES;
}

static int feed(pd_dec_t *dec, const stream_t *stream, size_t first_line, size_t tail)
{
  size_t lines = stream_lines(stream);
  for (size_t line = first_line; line < lines; line++) {
    if (tail && line == lines - 1) {
      pd_dec_feed_tail(dec, stream->bytes + line * PD_LINE_BYTES);
    } else {
      pd_dec_feed_line(dec, stream->bytes + line * PD_LINE_BYTES);
    }
  }
  return pd_dec_errors(dec);
}

/* random traffic */

typedef struct {
  pd_tap_cmd_t tap;
  uint64_t itime;
  uint64_t ts;
} cmd_t;

static uint32_t rng_state = 12345;

static uint32_t rnd(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

/* with odd_codes a quarter of the commands take a code outside the table */
static void random_tap(pd_tap_cmd_t *tap, int subch, int odd_codes)
{
  static const int codes[] = {1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16};
  static const int outside[] = {0, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31};
  tap->subch = subch;
  if (odd_codes && rnd() % 4 == 0) {
    tap->cmd = outside[rnd() % 16];
  } else {
    tap->cmd = codes[rnd() % 16];
  }
  tap->ap = (tap->cmd == PD_CMD_RD || tap->cmd == PD_CMD_WR) ? (int)(rnd() & 1) : 0;
  tap->rank = (int)(rnd() % 2);
  tap->bg = (int)(rnd() % 8);
  tap->bank = (int)(rnd() % 4);
  tap->addr = (tap->cmd == PD_CMD_RD || tap->cmd == PD_CMD_WR) ? (rnd() & 0x7ff) : (rnd() & 0x3ffff);
}

/* commands in merge order: time, then subchannel */
static size_t make_traffic(cmd_t *cmds, size_t max, int num_subch, uint64_t start_itime, uint64_t offset,
                           uint64_t ts_mask, int odd_codes)
{
  size_t n = 0;
  for (uint64_t itime = start_itime; n + (size_t)num_subch < max; itime++) {
    for (int s = 0; s < num_subch; s++) {
      if (rnd() % 3 == 0) {
        random_tap(&cmds[n].tap, s, odd_codes);
        cmds[n].itime = itime;
        cmds[n].ts = (itime + offset) & ts_mask;
        n++;
      }
    }
  }
  return n;
}

static void test_raw_layout(void)
{
  static const uint8_t want_a[PD_RAW_BYTES] = {0x41, 0x64, 0x35, 0xaf, 0x0a, 0x00,
                                               0x5e, 0x4d, 0x3c, 0x2b, 0x1a, 0x09};
  static const uint8_t want_b[PD_RAW_BYTES] = {0x22, 0xfe, 0xff, 0xff, 0x57, 0xda,
                                               0xff, 0xff, 0xff, 0xff, 0xff, 0xff};
  uint8_t got[PD_RAW_BYTES];
  pd_tap_cmd_t act = {1, PD_CMD_ACT, 0, 2, 3, 1, 0x2abcd};
  pd_enc_raw(got, &act, 0, 0, UINT64_C(0x123456789abc));
  CHECK(memcmp(got, want_a, sizeof(got)) == 0, "raw ACT record layout");
  pd_tap_cmd_t rda = {0, PD_CMD_RD, 1, 15, 7, 3, 0x5a5};
  pd_enc_raw(got, &rda, 0x1ffff, 1, UINT64_C(0xffffffffffff));
  CHECK(memcmp(got, want_b, sizeof(got)) == 0, "raw RDA record layout");

  /* decode the hand-built pair inside a block */
  int seen = 0;
  for (int which = 0; which < 2; which++) {
    stream_t stream;
    stream_init(&stream, 2, 0);
    if (which == 0) {
      stream_put(&stream, want_a, sizeof(want_a), UINT64_C(0x123456789abc));
    } else {
      stream_put(&stream, want_b, sizeof(want_b), UINT64_C(0xffffffffffff));
    }
    pd_dec_t *dec = pd_dec_create(NULL, 2, 48, "layout");
    pd_dec_keep_commands(dec, 1);
    feed(dec, &stream, 0, 1);
    CHECK(pd_dec_errors(dec) == 0, "layout decode errors %d", pd_dec_errors(dec));
    pd_record_t rec;
    while (pd_dec_pop(dec, &rec)) {
      if (rec.kind != PD_KIND_COMMAND) {
        continue;
      }
      if (seen == 0) {
      CHECK(rec.subch == 1 && rec.tap.cmd == PD_CMD_ACT && rec.tap.rank == 2 && rec.tap.bg == 3 &&
                rec.tap.bank == 1 && rec.tap.addr == 0x2abcd && rec.ts == UINT64_C(0x123456789abc),
            "decoded ACT fields");
      } else {
        CHECK(rec.subch == 0 && rec.tap.cmd == PD_CMD_RD && rec.tap.ap == 1 && rec.tap.rank == 15 &&
                  rec.tap.bg == 7 && rec.tap.bank == 3 && rec.tap.addr == 0x5a5 && rec.row == 0x1ffff &&
                  rec.rowvalid == 1 && rec.ts == UINT64_C(0xffffffffffff),
              "decoded RDA fields");
      }
      seen++;
    }
    pd_dec_destroy(dec);
    stream_free(&stream);
  }
  CHECK(seen == 2, "two commands decoded, got %d", seen);
}

/* codes 0 and 17 to 31 behind the escape */
static void test_escaped_codes(void)
{
  uint8_t got[PD_RAW_BYTES];
  pd_tap_cmd_t zero = {0, 0, 0, 0, 0, 0, 0x1234};
  pd_enc_raw(got, &zero, 0, 0, 0x40);
  CHECK(got[0] == 0x1f && got[2] == 0xd0 && got[3] == 0x48 && got[4] == 0x00 && got[5] == 0x00 && got[6] == 0x20,
        "raw code 0 record layout %02x %02x %02x %02x %02x %02x", got[0], got[2], got[3], got[4], got[5], got[6]);
  pd_tap_cmd_t odd = {3, 17, 1, 2, 5, 2, 0x3ffff};
  pd_enc_raw(got, &odd, 0, 0, 0x40);
  CHECK(got[0] == 0xff && got[4] == 0x1f && got[5] == 0x01, "raw code 17 record layout %02x %02x %02x", got[0],
        got[4], got[5]);

  /* the fault's order: code 0, commands, code 17, commands, all decoded once */
  static const int order[] = {PD_CMD_ACT, 0, PD_CMD_RD, PD_CMD_ACT, 17, PD_CMD_PREPB, PD_CMD_RD, 31, PD_CMD_PREPB};
  const int count = (int)(sizeof(order) / sizeof(order[0]));
  stream_t stream;
  stream_init(&stream, 1, 0);
  pd_sb_t *sb = pd_sb_create(1, 48);
  for (int i = 0; i < count; i++) {
    pd_tap_cmd_t tap = {0, order[i], 0, 0, 0, 0, order[i] == PD_CMD_RD ? 0x40 : 0x1234};
    pd_sb_add_command(sb, &tap, (uint64_t)(100 + 8 * i), (uint64_t)(100 + 8 * i), 0);
    stream_raw(&stream, &tap, (uint64_t)(100 + 8 * i));
  }
  pd_dec_t *dec = pd_dec_create(sb, 1, 48, "escape");
  pd_dec_begin(dec, 1, 1, 0);
  pd_dec_set_reference(dec, 100);
  pd_dec_keep_commands(dec, 1);
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  CHECK(pd_dec_errors(dec) == 0, "escape: %d errors", pd_dec_errors(dec));
  CHECK(pd_dec_count(dec, PD_COUNT_MATCHED) == (uint64_t)count, "escape: %llu of %d commands matched",
        (unsigned long long)pd_dec_count(dec, PD_COUNT_MATCHED), count);
  int seen = 0;
  pd_record_t rec;
  while (pd_dec_pop(dec, &rec)) {
    if (rec.kind == PD_KIND_COMMAND && seen < count) {
      CHECK(rec.tap.cmd == order[seen] && rec.ts == (uint64_t)(100 + 8 * seen) &&
                rec.tap.addr == (order[seen] == PD_CMD_RD ? 0x40u : 0x1234u),
            "escape: command %d decoded as code %d addr 0x%x", seen, rec.tap.cmd, rec.tap.addr);
      seen++;
    }
  }
  CHECK(seen == count, "escape: %d of %d commands popped", seen, count);
  pd_dec_destroy(dec);
  pd_sb_destroy(sb);

  /* a code written as it is, or an escape around a code of the table, is an error */
  for (int which = 0; which < 2; which++) {
    uint8_t *first = stream.bytes + PD_SYNC_BYTES + PD_RAW_BYTES;
    uint8_t saved[PD_RAW_BYTES];
    memcpy(saved, first, sizeof(saved));
    if (which == 0) {
      first[0] = 0x00;
    } else {
      first[4] = (uint8_t)((first[4] & 0x0f) | (PD_CMD_RD << 4));
    }
    dec = pd_dec_create(NULL, 1, 48, "escape-bad");
    pd_dec_set_verbose(dec, -1);
    pd_dec_begin(dec, 1, 1, 0);
    feed(dec, &stream, 0, 1);
    CHECK(pd_dec_errors(dec) > 0, "escape-bad %d: expected errors, got none", which);
    pd_dec_destroy(dec);
    memcpy(first, saved, sizeof(saved));
  }
  stream_free(&stream);
}

/* codes outside the table travel escaped, as cmd 31 with the code in col */
static void test_raw_escape(void)
{
  stream_t stream;
  stream_init(&stream, 2, 0);
  pd_sb_t *sb = pd_sb_create(2, 48);
  int sent = 0;
  for (int code = 0; code < 32; code++) {
    if (code >= PD_CMD_ACT && code <= PD_CMD_PDX) {
      continue;
    }
    pd_tap_cmd_t tap = {code % 2, code, code % 3 == 0, code % 2, code % 8, code % 4, 0x1234u + (uint32_t)code};
    uint8_t record[PD_RAW_BYTES];
    uint64_t ts = 1000 + 8 * (uint64_t)code;
    pd_enc_raw(record, &tap, 0, 0, ts);
    CHECK((record[0] & 0x1f) == PD_RAW_ESCAPE, "code %d: first byte 0x%02x", code, record[0]);
    stream_put(&stream, record, sizeof(record), ts);
    pd_sb_add_command(sb, &tap, ts, ts, 0);
    sent++;
  }
  pd_dec_t *dec = pd_dec_create(sb, 2, 48, "escape");
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  CHECK(pd_dec_errors(dec) == 0, "escaped records decode with %d errors", pd_dec_errors(dec));
  CHECK(pd_dec_count(dec, PD_COUNT_MATCHED) == (uint64_t)sent, "%llu of %d escaped commands matched",
        (unsigned long long)pd_dec_count(dec, PD_COUNT_MATCHED), sent);
  pd_dec_destroy(dec);
  pd_sb_destroy(sb);
  stream_free(&stream);

  /* an escape that names a code of the table, or sets col above bit 4 */
  static const uint32_t bad_col[] = {PD_CMD_RD, 0x31};
  for (int i = 0; i < 2; i++) {
    pd_tap_cmd_t tap = {0, 0, 0, 0, 0, 0, 0x55};
    uint8_t record[PD_RAW_BYTES];
    pd_enc_raw(record, &tap, 0, 0, 64);
    record[4] = (uint8_t)((record[4] & 0x0f) | ((bad_col[i] & 0x0f) << 4));
    record[5] = (uint8_t)((record[5] & 0x80) | (bad_col[i] >> 4));
    stream_init(&stream, 2, 0);
    stream_put(&stream, record, sizeof(record), 64);
    dec = pd_dec_create(NULL, 2, 48, "bad escape");
    pd_dec_set_verbose(dec, -1);
    feed(dec, &stream, 0, 1);
    CHECK(pd_dec_errors(dec) > 0, "escape with col 0x%03x decodes without an error", bad_col[i]);
    pd_dec_destroy(dec);
    stream_free(&stream);
  }
}

/* build a stream of traffic, optionally dropping commands into gap records */
typedef struct {
  int num_subch;
  int ts_width;
  uint64_t start_itime;
  uint64_t offset;
  size_t count;
  int drop_every;
  int gap_source_split;
  int duplicate_at;
  int swap_at;
  int corrupt_at;
  int gap_count_error;
  int silent_drop_at;
  int odd_codes;
} traffic_opts_t;

typedef struct {
  uint64_t itime;
  int cls;
  int subch;
  size_t cmd;
  int source;
  uint32_t count;
  uint64_t first;
  uint64_t last;
} event_t;

static int compare_event(const void *a, const void *b)
{
  const event_t *ea = a;
  const event_t *eb = b;
  if (ea->itime != eb->itime) {
    return ea->itime < eb->itime ? -1 : 1;
  }
  if (ea->cls != eb->cls) {
    return ea->cls - eb->cls;
  }
  if (ea->subch != eb->subch) {
    return ea->subch - eb->subch;
  }
  return ea->cmd < eb->cmd ? -1 : (ea->cmd > eb->cmd);
}

static int run_traffic(const traffic_opts_t *opts, int expect_errors, const char *name)
{
  uint64_t mask = opts->ts_width >= 64 ? ~UINT64_C(0) : ((UINT64_C(1) << opts->ts_width) - 1);
  cmd_t *cmds = calloc(opts->count + 16, sizeof(cmd_t));
  size_t n = make_traffic(cmds, opts->count, opts->num_subch, opts->start_itime, opts->offset, mask,
                          opts->odd_codes);
  event_t *events = calloc(2 * n + 16, sizeof(event_t));
  size_t nevents = 0;
  pd_sb_t *sb = pd_sb_create(opts->num_subch, opts->ts_width);
  stream_t stream;
  stream_init(&stream, opts->num_subch, opts->ts_width > 48);
  event_t open_gap[PD_MAX_SUBCH][2];
  memset(open_gap, 0, sizeof(open_gap));
  size_t lost = 0;

  for (size_t i = 0; i < n; i++) {
    pd_sb_add_command(sb, &cmds[i].tap, cmds[i].itime, cmds[i].ts, 0);
  }

  /* choose losses and build their gap records */
  for (size_t i = 0; i < n; i++) {
    int s = cmds[i].tap.subch;
    int dropped = opts->drop_every && (i % (size_t)opts->drop_every) < 3 && i > 10 && i + 40 < n;
    if (dropped) {
      int source = opts->gap_source_split ? (int)((i / 2) & 1) : 0;
      event_t *gap = &open_gap[s][source];
      if (gap->count == 0) {
        gap->itime = cmds[i].itime;
        gap->cls = PD_CLS_GAP;
        gap->subch = s;
        gap->source = source;
        gap->first = cmds[i].ts;
        gap->cmd = i;
      }
      gap->count++;
      gap->last = cmds[i].ts;
      lost++;
      continue;
    }
    if ((int)i == opts->silent_drop_at) {
      continue;
    }
    for (int src = 0; src < 2; src++) {
      if (open_gap[s][src].count && (rnd() & 1)) {
        events[nevents++] = open_gap[s][src];
        open_gap[s][src].count = 0;
      }
    }
    event_t *event = &events[nevents++];
    memset(event, 0, sizeof(*event));
    event->itime = cmds[i].itime;
    event->cls = PD_CLS_COMMAND;
    event->subch = s;
    event->cmd = i;
  }
  for (int s = 0; s < PD_MAX_SUBCH; s++) {
    for (int src = 0; src < 2; src++) {
      if (open_gap[s][src].count) {
        events[nevents++] = open_gap[s][src];
      }
    }
  }
  qsort(events, nevents, sizeof(event_t), compare_event);

  int miscount = opts->gap_count_error;
  for (size_t e = 0; e < nevents; e++) {
    const event_t *event = &events[e];
    if (event->cls == PD_CLS_GAP) {
      uint8_t record[PD_GAP_BYTES];
      uint32_t count = event->count;
      if (miscount && e >= nevents / 2 && event->count > 1) {
        count += (uint32_t)miscount;
        miscount = 0;
      }
      pd_enc_gap(record, event->subch, event->source, count, event->first, event->last);
      stream_put(&stream, record, sizeof(record), event->first);
      continue;
    }
    size_t i = event->cmd;
    if ((int)i == opts->swap_at) {
      const event_t *next = &events[e + 1];
      stream_raw(&stream, &cmds[next->cmd].tap, cmds[next->cmd].ts);
      stream_raw(&stream, &cmds[i].tap, cmds[i].ts);
      e++;
      continue;
    }
    pd_tap_cmd_t tap = cmds[i].tap;
    if ((int)i == opts->corrupt_at) {
      tap.bank ^= 1;
    }
    stream_raw(&stream, &tap, cmds[i].ts);
    if ((int)i == opts->duplicate_at) {
      stream_raw(&stream, &tap, cmds[i].ts);
    }
  }

  pd_dec_t *dec = pd_dec_create(sb, opts->num_subch, opts->ts_width, name);
  pd_dec_begin(dec, 1, 1, opts->offset);
  pd_dec_set_reference(dec, (opts->start_itime + opts->offset) & mask);
  if (expect_errors) {
    pd_dec_set_verbose(dec, -1);
  }
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  int errors = pd_dec_errors(dec);
  if (expect_errors) {
    CHECK(errors > 0, "%s: expected errors, got none", name);
  } else {
    CHECK(errors == 0, "%s: %d errors", name, errors);
    CHECK(pd_dec_count(dec, PD_COUNT_COMMANDS) == n - lost, "%s: commands decoded %llu of %zu", name,
          (unsigned long long)pd_dec_count(dec, PD_COUNT_COMMANDS), n - lost);
    CHECK(pd_dec_count(dec, PD_COUNT_GAP_LOST_CMDS) == lost, "%s: gaps count %llu of %zu lost", name,
          (unsigned long long)pd_dec_count(dec, PD_COUNT_GAP_LOST_CMDS), lost);
  }
  pd_dec_destroy(dec);
  pd_sb_destroy(sb);
  stream_free(&stream);
  free(cmds);
  free(events);
  return errors;
}

static void test_clean_streams(void)
{
  traffic_opts_t opts;
  memset(&opts, 0, sizeof(opts));
  opts.num_subch = 2;
  opts.ts_width = 48;
  opts.count = 3000;
  opts.duplicate_at = opts.swap_at = opts.corrupt_at = opts.silent_drop_at = -1;
  run_traffic(&opts, 0, "clean");

  opts.num_subch = 8;
  run_traffic(&opts, 0, "clean8");

  opts.num_subch = 1;
  run_traffic(&opts, 0, "clean1");

  /* 48-bit wrap between syncs */
  opts.num_subch = 2;
  opts.offset = (UINT64_C(1) << 48) - 2000;
  run_traffic(&opts, 0, "wrap48");

  /* low-48 wrap of a 64-bit timestamp */
  opts.ts_width = 64;
  opts.offset = (UINT64_C(0x0000ffffffffffff) - 3000) + (UINT64_C(0x1234) << 48);
  run_traffic(&opts, 0, "wrap64");

  /* the 64-bit wrap itself */
  opts.offset = ~UINT64_C(0) - 1500;
  run_traffic(&opts, 0, "wrap64full");

  /* losses from one and from two sources, with gap records at the first loss */
  opts.ts_width = 48;
  opts.offset = 77;
  opts.drop_every = 17;
  run_traffic(&opts, 0, "losses");
  opts.gap_source_split = 1;
  run_traffic(&opts, 0, "losses2");
  opts.num_subch = 8;
  run_traffic(&opts, 0, "losses8");

  /* codes outside the command table, escaped in the raw records */
  opts.odd_codes = 1;
  run_traffic(&opts, 0, "odd-codes-losses8");
  opts.num_subch = 2;
  opts.drop_every = 0;
  opts.gap_source_split = 0;
  run_traffic(&opts, 0, "odd-codes");
}

static void test_bad_streams(void)
{
  traffic_opts_t opts;
  memset(&opts, 0, sizeof(opts));
  opts.num_subch = 2;
  opts.ts_width = 48;
  opts.count = 1500;
  opts.duplicate_at = opts.swap_at = opts.corrupt_at = opts.silent_drop_at = -1;

  opts.duplicate_at = 700;
  run_traffic(&opts, 1, "duplicate");
  opts.duplicate_at = -1;

  opts.swap_at = 500;
  run_traffic(&opts, 1, "swapped");
  opts.swap_at = -1;

  opts.corrupt_at = 900;
  run_traffic(&opts, 1, "corrupt");
  opts.corrupt_at = -1;

  opts.silent_drop_at = 333;
  run_traffic(&opts, 1, "silent drop");
  opts.silent_drop_at = -1;

  opts.drop_every = 23;
  opts.gap_source_split = 1;
  opts.gap_count_error = 1;
  run_traffic(&opts, 1, "gap count high");
  opts.gap_count_error = -1;
  run_traffic(&opts, 1, "gap count low");
  opts.gap_count_error = 0;
  opts.drop_every = 0;

  /* the decoder is started with the wrong offset, so every internal time is off */
  cmd_t cmd;
  memset(&cmd, 0, sizeof(cmd));
  pd_sb_t *sb = pd_sb_create(1, 48);
  stream_t stream;
  stream_init(&stream, 1, 0);
  pd_tap_cmd_t tap = {0, PD_CMD_REFAB, 0, 1, 0, 0, 0};
  pd_sb_add_command(sb, &tap, 800, 900, 0);
  stream_raw(&stream, &tap, 900);
  pd_dec_t *dec = pd_dec_create(sb, 1, 48, "offset");
  pd_dec_set_verbose(dec, -1);
  pd_dec_begin(dec, 1, 1, 50);
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  CHECK(pd_dec_errors(dec) == 1, "wrong offset gives one error, got %d", pd_dec_errors(dec));
  pd_dec_destroy(dec);
  pd_sb_destroy(sb);
  stream_free(&stream);
}

/* gaps built by hand with exact accounting */
static void test_gaps(void)
{
  pd_sb_t *sb = pd_sb_create(2, 48);
  stream_t stream;
  stream_init(&stream, 2, 0);
  pd_tap_cmd_t tap = {0, PD_CMD_PREPB, 0, 0, 0, 0, 0};
  uint64_t ts[40];
  for (int i = 0; i < 40; i++) {
    ts[i] = 1000 + (uint64_t)i;
    tap.subch = 0;
    tap.bank = i & 3;
    pd_sb_add_command(sb, &tap, ts[i], ts[i], 0);
  }
  /* skid losses 5, 6, 8 and trace losses 7, 9, 10, interleaved */
  uint8_t record[PD_GAP_BYTES];
  for (int i = 0; i < 40; i++) {
    tap.bank = i & 3;
    if (i == 5) {
      pd_enc_gap(record, 0, 0, 3, ts[5], ts[8]);
      stream_put(&stream, record, sizeof(record), ts[5]);
    }
    if (i == 7) {
      pd_enc_gap(record, 0, 1, 3, ts[7], ts[10]);
      stream_put(&stream, record, sizeof(record), ts[7]);
    }
    if (i == 20) {
      pd_enc_gap(record, 0, 0, 1, ts[20], ts[20]);
      stream_put(&stream, record, sizeof(record), ts[20]);
    }
    if ((i >= 5 && i <= 10) || i == 20) {
      continue;
    }
    stream_raw(&stream, &tap, ts[i]);
  }
  pd_dec_t *dec = pd_dec_create(sb, 2, 48, "gaps");
  pd_dec_begin(dec, 1, 1, 0);
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  CHECK(pd_dec_errors(dec) == 0, "interleaved gaps: %d errors", pd_dec_errors(dec));
  CHECK(pd_dec_count(dec, PD_COUNT_SKID_LOST0) == 4, "skid losses %llu",
        (unsigned long long)pd_dec_count(dec, PD_COUNT_SKID_LOST0));
  CHECK(pd_dec_count(dec, PD_COUNT_TRACE_LOST0) == 3, "trace losses %llu",
        (unsigned long long)pd_dec_count(dec, PD_COUNT_TRACE_LOST0));
  pd_dec_destroy(dec);

  /* a gap that claims one record too many */
  stream_free(&stream);
  stream_init(&stream, 2, 0);
  for (int i = 0; i < 40; i++) {
    tap.bank = i & 3;
    if (i == 5) {
      pd_enc_gap(record, 0, 0, 4, ts[5], ts[7]);
      stream_put(&stream, record, sizeof(record), ts[5]);
    }
    if (i >= 5 && i <= 7) {
      continue;
    }
    stream_raw(&stream, &tap, ts[i]);
  }
  dec = pd_dec_create(sb, 2, 48, "gap over");
  pd_dec_set_verbose(dec, -1);
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  CHECK(pd_dec_errors(dec) > 0, "gap counting one too many is caught");
  pd_dec_destroy(dec);

  /* a gap that counts one record too few */
  stream_free(&stream);
  stream_init(&stream, 2, 0);
  for (int i = 0; i < 40; i++) {
    tap.bank = i & 3;
    if (i == 5) {
      pd_enc_gap(record, 0, 0, 2, ts[5], ts[7]);
      stream_put(&stream, record, sizeof(record), ts[5]);
    }
    if (i >= 5 && i <= 7) {
      continue;
    }
    stream_raw(&stream, &tap, ts[i]);
  }
  dec = pd_dec_create(sb, 2, 48, "gap under");
  pd_dec_set_verbose(dec, -1);
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  CHECK(pd_dec_errors(dec) > 0, "gap counting one too few is caught");
  pd_dec_destroy(dec);

  /* a gap whose span is off by one */
  stream_free(&stream);
  stream_init(&stream, 2, 0);
  for (int i = 0; i < 40; i++) {
    tap.bank = i & 3;
    if (i == 5) {
      pd_enc_gap(record, 0, 0, 3, ts[5], ts[8]);
      stream_put(&stream, record, sizeof(record), ts[5]);
    }
    if (i >= 5 && i <= 7) {
      continue;
    }
    stream_raw(&stream, &tap, ts[i]);
  }
  dec = pd_dec_create(sb, 2, 48, "gap span");
  pd_dec_set_verbose(dec, -1);
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  CHECK(pd_dec_errors(dec) > 0, "gap with a wrong last timestamp is caught");
  pd_dec_destroy(dec);

  pd_sb_destroy(sb);
  stream_free(&stream);
}

static void test_sync_and_padding(void)
{
  pd_tap_cmd_t tap = {0, PD_CMD_PREAB, 0, 0, 0, 0, 0};
  stream_t stream;

  /* wrong sequence number in block 2 */
  stream_init(&stream, 1, 0);
  stream.bad_seq_at = 2;
  for (int i = 0; i < 1200; i++) {
    stream_raw(&stream, &tap, (uint64_t)i);
  }
  pd_dec_t *dec = pd_dec_create(NULL, 1, 48, "seq");
  pd_dec_set_verbose(dec, -1);
  feed(dec, &stream, 0, 1);
  CHECK(pd_dec_errors(dec) >= 1, "bad sync seq is caught");
  pd_dec_destroy(dec);
  stream_free(&stream);

  /* wrong record count in block 1 */
  stream_init(&stream, 1, 0);
  stream.bad_count_at = 1;
  for (int i = 0; i < 1200; i++) {
    stream_raw(&stream, &tap, (uint64_t)i);
  }
  dec = pd_dec_create(NULL, 1, 48, "count");
  pd_dec_set_verbose(dec, -1);
  feed(dec, &stream, 0, 1);
  CHECK(pd_dec_errors(dec) >= 1, "bad sync count is caught");
  pd_dec_destroy(dec);

  /* a clean stream decodes with every block counted */
  stream.bad_count_at = -1;
  dec = pd_dec_create(NULL, 1, 48, "blocks");
  stream_free(&stream);
  stream_init(&stream, 1, 0);
  for (int i = 0; i < 1200; i++) {
    stream_raw(&stream, &tap, (uint64_t)i);
  }
  feed(dec, &stream, 0, 1);
  CHECK(pd_dec_errors(dec) == 0, "clean blocks: %d errors", pd_dec_errors(dec));
  CHECK(pd_dec_count(dec, PD_COUNT_BLOCKS) == (1200 * 12 + 4071) / 4072, "blocks %llu",
        (unsigned long long)pd_dec_count(dec, PD_COUNT_BLOCKS));
  CHECK(pd_dec_count(dec, PD_COUNT_RECORDS) == 1200, "records %llu",
        (unsigned long long)pd_dec_count(dec, PD_COUNT_RECORDS));
  CHECK(pd_dec_block_of(dec, 0) == 0 && pd_dec_block_of(dec, 400) == 1 && pd_dec_block_count(dec, 1) == 339,
        "block lookup: %lld %lld %lld", (long long)pd_dec_block_of(dec, 0), (long long)pd_dec_block_of(dec, 400),
        (long long)pd_dec_block_count(dec, 1));
  pd_dec_destroy(dec);

  /* start at block 2 of the same stream */
  dec = pd_dec_create(NULL, 1, 48, "midstream");
  pd_dec_begin(dec, 0, 0, 0);
  feed(dec, &stream, 2 * PD_LINES_PER_BLOCK, 1);
  CHECK(pd_dec_errors(dec) == 0, "mid-stream start: %d errors", pd_dec_errors(dec));
  CHECK(pd_dec_count(dec, PD_COUNT_FIRST_SEQ) == 2 && pd_dec_count(dec, PD_COUNT_FIRST_COUNT) == 2 * 339,
        "mid-stream first sync %llu %llu", (unsigned long long)pd_dec_count(dec, PD_COUNT_FIRST_SEQ),
        (unsigned long long)pd_dec_count(dec, PD_COUNT_FIRST_COUNT));
  pd_dec_destroy(dec);

  /* padding in the middle of a block */
  size_t cut = 5 * PD_LINE_BYTES + 3;
  memmove(stream.bytes + cut + 4, stream.bytes + cut, 2000);
  memset(stream.bytes + cut, 0, 4);
  dec = pd_dec_create(NULL, 1, 48, "padding");
  pd_dec_set_verbose(dec, -1);
  pd_dec_feed_line(dec, stream.bytes);
  for (int line = 1; line < 20; line++) {
    pd_dec_feed_line(dec, stream.bytes + line * PD_LINE_BYTES);
  }
  CHECK(pd_dec_errors(dec) >= 1, "padding inside a block is caught");
  pd_dec_destroy(dec);

  /* the same padding is caught with line-end pads allowed, because it ends inside a line */
  dec = pd_dec_create(NULL, 1, 48, "padding in a line");
  pd_dec_set_verbose(dec, -1);
  pd_dec_allow_line_pad(dec, 1);
  for (int line = 0; line < 20; line++) {
    pd_dec_feed_line(dec, stream.bytes + line * PD_LINE_BYTES);
  }
  CHECK(pd_dec_errors(dec) >= 1, "padding that ends inside a line is caught with line-end pads allowed");
  pd_dec_destroy(dec);
  stream_free(&stream);

  /* a pad to the end of a line inside a block, as an idle timeout writes it */
  for (int allow = 0; allow < 2; allow++) {
    stream_init(&stream, 1, 0);
    for (int i = 0; i < 31; i++) {
      stream_raw(&stream, &tap, (uint64_t)i);
    }
    stream_grow(&stream, PD_LINE_BYTES);
    stream.length = (stream.length + PD_LINE_BYTES - 1) / PD_LINE_BYTES * PD_LINE_BYTES;
    for (int i = 31; i < 60; i++) {
      stream_raw(&stream, &tap, (uint64_t)i);
    }
    dec = pd_dec_create(NULL, 1, 48, "line pad");
    pd_dec_set_verbose(dec, -1);
    pd_dec_allow_line_pad(dec, allow);
    feed(dec, &stream, 0, 1);
    if (allow) {
      CHECK(pd_dec_errors(dec) == 0 && pd_dec_count(dec, PD_COUNT_RECORDS) == 60,
            "line-end pad allowed: %d errors, %llu records", pd_dec_errors(dec),
            (unsigned long long)pd_dec_count(dec, PD_COUNT_RECORDS));
    } else {
      CHECK(pd_dec_errors(dec) >= 1, "line-end pad inside a block is caught unless allowed");
    }
    pd_dec_destroy(dec);
    stream_free(&stream);
  }

  /* a record that straddles the block end */
  stream_init(&stream, 1, 0);
  for (int i = 0; i < 339; i++) {
    stream_raw(&stream, &tap, (uint64_t)i);
  }
  uint8_t record[PD_RAW_BYTES];
  pd_enc_raw(record, &tap, 0, 0, 400);
  memcpy(stream.bytes + stream.length, record, 8);
  stream.length = PD_BLOCK_BYTES;
  dec = pd_dec_create(NULL, 1, 48, "straddle");
  pd_dec_set_verbose(dec, -1);
  feed(dec, &stream, 0, 0);
  CHECK(pd_dec_errors(dec) >= 1, "record across a block end is caught");
  pd_dec_destroy(dec);
  stream_free(&stream);

  /* a reserved statistics record, then recovery at the next block */
  stream_init(&stream, 1, 0);
  for (int i = 0; i < 700; i++) {
    stream_raw(&stream, &tap, (uint64_t)i);
  }
  stream.bytes[24 + 12 * 10] = PD_KIND_HOTROW;
  dec = pd_dec_create(NULL, 1, 48, "reserved");
  pd_dec_set_verbose(dec, -1);
  feed(dec, &stream, 0, 1);
  CHECK(pd_dec_errors(dec) >= 1, "reserved record kind is reported");
  CHECK(pd_dec_count(dec, PD_COUNT_BLOCKS) == 3, "decoding resumes at the next sync");
  pd_dec_destroy(dec);
  stream_free(&stream);
}

static void test_side_records(void)
{
  pd_sb_t *sb = pd_sb_create(2, 48);
  stream_t stream;
  stream_init(&stream, 2, 0);
  uint8_t record[PD_VIOLATION_BYTES];
  pd_tap_cmd_t act = {1, PD_CMD_ACT, 0, 1, 2, 3, 0x100};
  pd_tap_cmd_t rd = {1, PD_CMD_RD, 0, 1, 2, 3, 0x10};
  pd_tap_cmd_t pre0 = {0, PD_CMD_PREPB, 0, 0, 1, 1, 0};
  pd_tap_cmd_t pre1 = {1, PD_CMD_PREPB, 0, 0, 1, 1, 0};

  /* clock 100: ACT at phase 0, software trigger at 800, RD at phase 5; both subchannels at phase 7 */
  pd_sb_add_command(sb, &act, 800, 800, 0);
  pd_sb_add_trigger(sb, 800, 800, 0);
  pd_sb_add_command(sb, &rd, 805, 805, 0);
  pd_sb_add_command(sb, &pre0, 807, 807, 0);
  pd_sb_add_command(sb, &pre1, 807, 807, 0);
  /* load at clock 101: phase 0 reads 5000 */
  pd_sb_add_load(sb, 808, 5000, 808, 0);
  pd_sb_add_command(sb, &pre0, 808, 5000, 0);
  pd_sb_add_command(sb, &pre1, 810, 5002, 0);

  stream_raw(&stream, &act, 800);
  pd_enc_trigger(record, 0, 0, 0, 800);
  stream_put(&stream, record, PD_TRIGGER_BYTES, 800);
  stream_raw(&stream, &rd, 805);
  pd_record_t viol;
  memset(&viol, 0, sizeof(viol));
  viol.rule = 19;
  viol.subch = 1;
  viol.tap.rank = 1;
  viol.tap.bg = 2;
  viol.tap.bank = 3;
  viol.first_ts = 800;
  viol.second_ts = 805;
  viol.measured = 5;
  viol.programmed = 20;
  viol.first_cmd = PD_CMD_ACT;
  viol.second_cmd = PD_CMD_RD;
  stream_raw(&stream, &pre0, 807);
  stream_raw(&stream, &pre1, 807);
  pd_enc_violation(record, &viol);
  stream_put(&stream, record, PD_VIOLATION_BYTES, 805);
  pd_enc_time_load(record, 5000, 808);
  stream_put(&stream, record, PD_TIME_LOAD_BYTES, 5000);
  stream_raw(&stream, &pre0, 5000);
  stream_raw(&stream, &pre1, 5002);

  /* the violation sits after a later command, so the stream is out of order */
  pd_dec_t *dec = pd_dec_create(sb, 2, 48, "side-order");
  pd_dec_set_verbose(dec, -1);
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  CHECK(pd_dec_errors(dec) == 1, "violation after later commands: one order error, got %d", pd_dec_errors(dec));
  pd_dec_destroy(dec);

  /* the same records in merge order */
  stream_free(&stream);
  stream_init(&stream, 2, 0);
  stream_raw(&stream, &act, 800);
  pd_enc_trigger(record, 0, 0, 0, 800);
  stream_put(&stream, record, PD_TRIGGER_BYTES, 800);
  stream_raw(&stream, &rd, 805);
  pd_enc_violation(record, &viol);
  stream_put(&stream, record, PD_VIOLATION_BYTES, 805);
  stream_raw(&stream, &pre0, 807);
  stream_raw(&stream, &pre1, 807);
  pd_enc_time_load(record, 5000, 808);
  stream_put(&stream, record, PD_TIME_LOAD_BYTES, 5000);
  stream_raw(&stream, &pre0, 5000);
  stream_raw(&stream, &pre1, 5002);
  dec = pd_dec_create(sb, 2, 48, "side");
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  CHECK(pd_dec_errors(dec) == 0, "side records in order: %d errors", pd_dec_errors(dec));
  CHECK(pd_dec_count(dec, PD_COUNT_TRIGGERS) == 1 && pd_dec_count(dec, PD_COUNT_VIOLATIONS) == 1 &&
            pd_dec_count(dec, PD_COUNT_TIME_LOADS) == 1,
        "side record counts");
  CHECK(pd_dec_offset(dec) == 5000 - 808, "offset after load %llu", (unsigned long long)pd_dec_offset(dec));
  pd_record_t rec;
  int triggers = 0;
  while (pd_dec_pop(dec, &rec)) {
    if (rec.kind == PD_KIND_TRIGGER) {
      triggers++;
      CHECK(rec.index == 1 && rec.ts == 800 && rec.itime == 800, "trigger index %llu ts %llu",
            (unsigned long long)rec.index, (unsigned long long)rec.ts);
    }
  }
  CHECK(triggers == 1, "trigger popped");
  pd_dec_destroy(dec);

  /* subchannel 1 ahead of subchannel 0 in the same phase */
  stream_free(&stream);
  stream_init(&stream, 2, 0);
  stream_raw(&stream, &pre1, 807);
  stream_raw(&stream, &pre0, 807);
  dec = pd_dec_create(NULL, 2, 48, "same-phase");
  pd_dec_set_verbose(dec, -1);
  feed(dec, &stream, 0, 1);
  CHECK(pd_dec_errors(dec) == 1, "subchannel order within a phase, got %d errors", pd_dec_errors(dec));
  pd_dec_destroy(dec);

  /* wrong measured spacing */
  stream_free(&stream);
  stream_init(&stream, 2, 0);
  stream_raw(&stream, &act, 800);
  stream_raw(&stream, &rd, 805);
  viol.measured = 6;
  pd_enc_violation(record, &viol);
  stream_put(&stream, record, PD_VIOLATION_BYTES, 805);
  dec = pd_dec_create(NULL, 2, 48, "measured");
  pd_dec_set_verbose(dec, -1);
  feed(dec, &stream, 0, 1);
  CHECK(pd_dec_errors(dec) == 1, "wrong measured spacing, got %d errors", pd_dec_errors(dec));
  pd_dec_destroy(dec);

  /* a missing load and a missing trigger */
  stream_free(&stream);
  stream_init(&stream, 2, 0);
  stream_raw(&stream, &act, 800);
  stream_raw(&stream, &rd, 805);
  stream_raw(&stream, &pre0, 807);
  stream_raw(&stream, &pre1, 807);
  stream_raw(&stream, &pre0, 5000);
  stream_raw(&stream, &pre1, 5002);
  dec = pd_dec_create(sb, 2, 48, "missing side");
  pd_dec_set_verbose(dec, -1);
  pd_dec_begin(dec, 1, 0, 0);
  feed(dec, &stream, 0, 1);
  pd_dec_finish(dec, 0, 0);
  CHECK(pd_dec_errors(dec) >= 2, "missing load and trigger, got %d errors", pd_dec_errors(dec));
  pd_dec_destroy(dec);

  pd_sb_destroy(sb);
  stream_free(&stream);
}

/* A sequencer trigger record is placed at the later of its own time and the place of the one before it. */
static void test_trigger_place(void)
{
  /* records by source (-1 for a command) and timestamp */
  const int sources[3][4] = {{-1, 2, 1, -1}, {-1, 0, 0, -1}, {-1, 2, -1, 1}};
  const uint64_t times[3][4] = {{800, 806, 803, 807}, {800, 806, 803, 807}, {800, 806, 807, 803}};
  const char *names[3] = {"seq place", "soft place", "seq behind"};
  const int errors[3] = {0, 1, 1};
  pd_tap_cmd_t pre0 = {0, PD_CMD_PREPB, 0, 0, 1, 1, 0};
  uint8_t record[PD_TRIGGER_BYTES];

  for (int form = 0; form < 3; form++) {
    stream_t stream;
    pd_dec_t *dec;
    stream_init(&stream, 2, 0);
    for (int i = 0; i < 4; i++) {
      if (sources[form][i] < 0) {
        stream_raw(&stream, &pre0, times[form][i]);
      } else {
        pd_enc_trigger(record, sources[form][i], sources[form][i] ? 1 : 0, 0, times[form][i]);
        stream_put(&stream, record, PD_TRIGGER_BYTES, times[form][i]);
      }
    }
    dec = pd_dec_create(NULL, 2, 48, names[form]);
    pd_dec_set_verbose(dec, -1);
    feed(dec, &stream, 0, 1);
    CHECK(pd_dec_errors(dec) == errors[form], "%s: %d errors, expected %d", names[form], pd_dec_errors(dec),
          errors[form]);
    pd_dec_destroy(dec);
    stream_free(&stream);
  }
}

static void test_open_ends(void)
{
  /* a window cut out of the middle: earlier and later commands are not in it */
  pd_sb_t *sb = pd_sb_create(2, 48);
  cmd_t *cmds = calloc(4000, sizeof(cmd_t));
  size_t n = make_traffic(cmds, 4000, 2, 100, 0, (UINT64_C(1) << 48) - 1, 0);
  stream_t stream;
  stream_init(&stream, 2, 0);
  for (size_t i = 0; i < n; i++) {
    pd_sb_add_command(sb, &cmds[i].tap, cmds[i].itime, cmds[i].ts, 0);
    stream_raw(&stream, &cmds[i].tap, cmds[i].ts);
  }
  pd_dec_t *dec = pd_dec_create(sb, 2, 48, "window");
  pd_dec_begin(dec, 0, 0, 0);
  size_t blocks = stream.length / PD_BLOCK_BYTES;
  for (size_t line = PD_LINES_PER_BLOCK; line < (blocks - 1) * PD_LINES_PER_BLOCK; line++) {
    pd_dec_feed_line(dec, stream.bytes + line * PD_LINE_BYTES);
  }
  pd_dec_finish(dec, 1, 1);
  CHECK(pd_dec_errors(dec) == 0, "open window: %d errors", pd_dec_errors(dec));
  pd_dec_destroy(dec);

  dec = pd_dec_create(sb, 2, 48, "closed window");
  pd_dec_set_verbose(dec, -1);
  pd_dec_begin(dec, 0, 0, 0);
  for (size_t line = PD_LINES_PER_BLOCK; line < (blocks - 1) * PD_LINES_PER_BLOCK; line++) {
    pd_dec_feed_line(dec, stream.bytes + line * PD_LINE_BYTES);
  }
  pd_dec_finish(dec, 1, 0);
  CHECK(pd_dec_errors(dec) > 0, "a strict tail misses the last block");
  pd_dec_destroy(dec);

  pd_sb_destroy(sb);
  stream_free(&stream);
  free(cmds);
}

int main(void)
{
  test_raw_layout();
  test_escaped_codes();
  test_raw_escape();
  test_clean_streams();
  test_bad_streams();
  test_gaps();
  test_sync_and_padding();
  test_side_records();
  test_trigger_place();
  test_open_ends();
  printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
