#include "pd_codec_model.h"
#include "pd_trace_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "test_check.h"

static uint64_t rng_state = 0x9e3779b97f4a7c15u;

static uint32_t rnd(uint32_t range)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return range ? (uint32_t)(rng_state % range) : 0;
}

static uint64_t mask_of(int width)
{
  return width >= 64 ? ~UINT64_C(0) : ((UINT64_C(1) << width) - 1);
}

static void put_le(uint8_t *bytes, uint64_t value, int count)
{
  for (int i = 0; i < count; i++) {
    bytes[i] = (uint8_t)(value >> (8 * i));
  }
}

/* hand-coded records from the format tables */

static void test_known_records(void)
{
  pd_codec_ctx_t ctx;
  pd_codec_rows_t rows;
  pd_coded_t out;
  char err[96];
  memset(&ctx, 0, sizeof(ctx));
  memset(&rows, 0, sizeof(rows));

  /* COL, RD column 0x123, rank 1 bg 2 bank 3, row 0x2abcd present, absolute time */
  const uint8_t col[] = {0x59, 0x23, 0x09, 0x4d, 0xcd, 0xab, 0x02, 0x9a, 0x78, 0x56, 0x34, 0x12, 0x00};
  CHECK(pd_codec_length(col, sizeof(col)) == 13, "COL length %zu", pd_codec_length(col, sizeof(col)));
  CHECK(pd_codec_decode(col, &ctx, &rows, 48, 0, 0, &out, err, sizeof(err)) == 0, "COL decode: %s", err);
  CHECK(out.kind == PD_CODED_COL && out.subch == 1 && out.count == 1, "COL kind %d subch %d", out.kind, out.subch);
  CHECK(out.cmd[0].tap.cmd == PD_CMD_RD && out.cmd[0].tap.addr == 0x123 && out.cmd[0].tap.rank == 1 &&
          out.cmd[0].tap.bg == 2 && out.cmd[0].tap.bank == 3 && out.cmd[0].tap.ap == 0,
        "COL fields cmd %d addr 0x%x r%d bg%d b%d", out.cmd[0].tap.cmd, out.cmd[0].tap.addr, out.cmd[0].tap.rank,
        out.cmd[0].tap.bg, out.cmd[0].tap.bank);
  CHECK(out.cmd[0].row == 0x2abcd && out.cmd[0].rowvalid == 1, "COL row 0x%x", out.cmd[0].row);
  CHECK(out.cmd[0].ts == UINT64_C(0x123456789a), "COL ts 0x%llx", (unsigned long long)out.cmd[0].ts);
  CHECK(ctx.t == UINT64_C(0x123456789a) && ctx.column == 0x123 && ctx.s == 0x123 && ctx.location == 0x1a1,
        "state after COL");

  /* NEXT, repeat: same bank and command, column 0x123 + S, row from H */
  ctx.s = 8;
  ctx.d = 4;
  const uint8_t next[] = {0x21};
  CHECK(pd_codec_length(next, 1) == 1, "NEXT length");
  CHECK(pd_codec_decode(next, &ctx, &rows, 48, 0, 0, &out, err, sizeof(err)) == 0, "NEXT decode: %s", err);
  CHECK(out.cmd[0].tap.addr == 0x12b && out.cmd[0].row == 0x2abcd && out.cmd[0].row_available &&
          out.cmd[0].ts == UINT64_C(0x123456789e),
        "NEXT addr 0x%x row 0x%x ts 0x%llx", out.cmd[0].tap.addr, out.cmd[0].row, (unsigned long long)out.cmd[0].ts);

  /* RUN of four REFsb over banks 0 to 3, rank 2 bg 5, spacing 3, short delta 5 */
  const uint8_t run[] = {0xe8, 0x45, 0x8a, 0x0c, 0x00, 0x00, 0x05};
  CHECK(pd_codec_length(run, sizeof(run)) == 7, "RUN length");
  CHECK(pd_codec_decode(run, &ctx, &rows, 48, 0, 0, &out, err, sizeof(err)) == 0, "RUN decode: %s", err);
  CHECK(out.count == 4, "RUN members %d", out.count);
  for (int k = 0; k < out.count && k < 4; k++) {
    CHECK(out.cmd[k].tap.cmd == PD_CMD_REFSB && out.cmd[k].tap.bank == k && out.cmd[k].tap.rank == 2 &&
            out.cmd[k].tap.bg == 5 && out.cmd[k].ts == UINT64_C(0x123456789e) + 5 + 3 * (uint64_t)k,
          "RUN member %d", k);
  }
  CHECK(ctx.t == UINT64_C(0x123456789e) + 14 && ctx.d == 5, "state after RUN");

  /* RUN of seventeen REFab of rank 3 at a spacing of 3,900 CK, long delta 3,900 */
  const uint8_t long_run[] = {0xf0, 0x68, 0xc0, 0xf3, 0x3c, 0x00, 0x3c, 0x0f};
  uint64_t run_from = ctx.t;
  CHECK(pd_codec_decode(long_run, &ctx, &rows, 48, 0, 0, &out, err, sizeof(err)) == 0, "long RUN decode: %s", err);
  CHECK(out.count == 17 && out.cmd[16].tap.cmd == PD_CMD_REFAB && out.cmd[16].tap.rank == 3 &&
          out.cmd[16].tap.bank == 0 && out.cmd[16].ts == run_from + 3900 * 17,
        "long RUN: %d members, last ts 0x%llx", out.count, (unsigned long long)out.cmd[16].ts);
  CHECK(ctx.t == run_from + 3900 * 17, "state after the long RUN");

  /* ACTN row delta -1 and ACTF, both from R */
  ctx.r = 0x10;
  const uint8_t actn[] = {0x60, 0x00, 0xfc};
  CHECK(pd_codec_decode(actn, &ctx, &rows, 48, 0, 0, &out, err, sizeof(err)) == 0, "ACTN decode: %s", err);
  CHECK(out.cmd[0].tap.cmd == PD_CMD_ACT && out.cmd[0].tap.addr == 0xf && ctx.r == 0xf, "ACTN row 0x%x",
        out.cmd[0].tap.addr);
  const uint8_t actf[] = {0x80, 0x00, 0xfc, 0xff, 0x0f};
  CHECK(pd_codec_decode(actf, &ctx, &rows, 48, 0, 0, &out, err, sizeof(err)) == 0, "ACTF decode: %s", err);
  CHECK(out.cmd[0].tap.addr == 0xe, "ACTF row 0x%x", out.cmd[0].tap.addr);

  /* CMDF of an MRW, addr 0x2a5 */
  const uint8_t cmdf[] = {0xc0, 0x0b, 0x80, 0x52, 0x01, 0x00};
  CHECK(pd_codec_decode(cmdf, &ctx, &rows, 48, 0, 0, &out, err, sizeof(err)) == 0, "CMDF decode: %s", err);
  CHECK(out.cmd[0].tap.cmd == PD_CMD_MRW && out.cmd[0].tap.addr == 0x2a5, "CMDF cmd %d addr 0x%x",
        out.cmd[0].tap.cmd, out.cmd[0].tap.addr);

  /* malformed records are refused */
  const uint8_t bad_run[] = {0xe0, 0x00, 0x00, 0x00, 0x00, 0x00};
  CHECK(pd_codec_decode(bad_run, &ctx, &rows, 48, 0, 0, &out, err, sizeof(err)) != 0, "RUN with spacing 0 accepted");
  const uint8_t bad_step[] = {0xe0, 0x0c, 0x00, 0x04, 0x00, 0x00};
  CHECK(pd_codec_decode(bad_step, &ctx, &rows, 48, 0, 0, &out, err, sizeof(err)) != 0, "RUN with step 3 accepted");
  const uint8_t bad_cmds[] = {0xa0, 0x01, 0x00};
  CHECK(pd_codec_decode(bad_cmds, &ctx, &rows, 48, 0, 0, &out, err, sizeof(err)) != 0, "CMDS of an ACT accepted");

  /* absolute time on a 64-bit build extends from the reference */
  const uint8_t abs_time[] = {0xb8, 0x0e, 0x00, 0x05, 0x00, 0x00, 0x00, 0x00, 0x00};
  CHECK(pd_codec_decode(abs_time, &ctx, &rows, 64, 1, UINT64_C(0x0001fffffffffff0), &out, err, sizeof(err)) == 0,
        "absolute decode: %s", err);
  CHECK(out.cmd[0].ts == UINT64_C(0x0002000000000005), "64-bit extension 0x%llx", (unsigned long long)out.cmd[0].ts);

  /* context layout */
  pd_codec_ctx_t packed_ctx;
  memset(&packed_ctx, 0, sizeof(packed_ctx));
  packed_ctx.t = UINT64_C(0x1122334455);
  packed_ctx.d = 7;
  packed_ctx.r = 0x3ffff;
  packed_ctx.column = 0x7ff;
  packed_ctx.write = 1;
  packed_ctx.s = 1;
  uint8_t bytes[PD_CONTEXT_BYTES];
  const uint8_t want[PD_CONTEXT_BYTES] = {0x55, 0x44, 0x33, 0x22, 0x11, 0, 0, 0, 7, 0xff, 0xff, 0xff, 0x1f, 0x40, 0x01, 0};
  pd_codec_ctx_pack(bytes, &packed_ctx, 48);
  CHECK(memcmp(bytes, want, sizeof(want)) == 0, "context layout");
  pd_codec_ctx_t back;
  pd_codec_ctx_unpack(bytes, &back, 48);
  CHECK(pd_codec_ctx_equal(&back, &packed_ctx), "context round trip");
}

/* random streams through the encoder, a packer and the trace decoder */

typedef struct {
  int num_subch;
  int ts_width;
  uint64_t mask;
  uint8_t *bytes;
  size_t capacity;
  size_t block_start;
  size_t fill;
  uint32_t seq;
  uint64_t count;
  uint64_t last_ts;
  pd_codec_enc_t enc;
  size_t commands_from_block[4096];
  uint64_t offset_at_block[4096];
  size_t commands;
  uint64_t offset;
  size_t record_bytes;
  size_t runs;
  size_t runs_after_gap;
} packer_t;

static void pack_block_start(packer_t *pk)
{
  if (pk->fill != 0) {
    pk->fill = pk->block_start + PD_BLOCK_BYTES;
  }
  pk->block_start = pk->fill;
  uint8_t *sync = pk->bytes + pk->fill;
  size_t length = PD_SYNC_BYTES + PD_CONTEXT_BYTES * (size_t)pk->num_subch;
  memset(sync, 0, PD_BLOCK_BYTES);
  sync[0] = PD_KIND_SYNC;
  sync[1] = (uint8_t)(1 | ((pk->num_subch - 1) << 1) | (pk->ts_width > 48 ? 0x10 : 0));
  put_le(sync + 2, PD_CONTEXT_BYTES * (uint64_t)pk->num_subch, 2);
  put_le(sync + 4, pk->seq, 4);
  put_le(sync + 8, pk->last_ts, 8);
  put_le(sync + 16, pk->count, 8);
  for (int s = 0; s < pk->num_subch; s++) {
    pd_codec_ctx_pack(sync + PD_SYNC_BYTES + PD_CONTEXT_BYTES * s, &pk->enc.ctx[s], pk->ts_width);
  }
  pk->commands_from_block[pk->seq] = pk->commands;
  pk->offset_at_block[pk->seq] = pk->offset;
  pk->seq++;
  pk->fill += length;
  pd_codec_enc_block_start(&pk->enc);
}

static void pack_init(packer_t *pk, int num_subch, int ts_width)
{
  memset(pk, 0, sizeof(*pk));
  pk->num_subch = num_subch;
  pk->ts_width = ts_width;
  pk->mask = mask_of(ts_width);
  pk->capacity = (size_t)PD_BLOCK_BYTES * 1024;
  pk->bytes = calloc(pk->capacity, 1);
  pd_codec_enc_init(&pk->enc, num_subch, ts_width);
  pack_block_start(pk);
}

static void pack_bytes(packer_t *pk, const uint8_t *record, size_t length, uint64_t ts, size_t commands)
{
  memcpy(pk->bytes + pk->fill, record, length);
  pk->fill += length;
  pk->count++;
  pk->last_ts = ts;
  pk->commands += commands;
}

static int block_fits(const packer_t *pk, size_t length)
{
  return pk->fill + length <= pk->block_start + PD_BLOCK_BYTES;
}

static void pack_other(packer_t *pk, const uint8_t *record, size_t length, uint64_t ts)
{
  if (!block_fits(pk, length)) {
    pack_block_start(pk);
  }
  pack_bytes(pk, record, length, ts, 0);
}

/* packs the records that the encoder wrote, and counts runs and their members */
static void pack_records(packer_t *pk, const uint8_t *records, size_t length, uint64_t last_ts)
{
  size_t at = 0;
  while (at < length) {
    size_t record = pd_codec_length(records + at, length - at);
    size_t members = 1;
    if ((records[at] >> 5) == PD_CODED_RUN) {
      members = (size_t)((records[at + 2] >> 6) | ((records[at + 3] & 3) << 2)) + 2;
      pk->runs++;
    }
    pk->record_bytes += record;
    pack_bytes(pk, records + at, record, last_ts, members);
    at += record;
  }
}

/* encodes once against a copy, and again after a new block if it did not fit */
static void pack_command(packer_t *pk, const pd_tap_cmd_t *tap, uint64_t ts, uint32_t row, int rowvalid)
{
  uint8_t records[2 * PD_CODED_MAX_BYTES];
  int commands;
  pd_codec_enc_t saved = pk->enc;
  uint64_t run_ts = pk->enc.run[tap->subch].last_ts;
  size_t length = pd_codec_enc_offer(&pk->enc, tap, ts, row, rowvalid, records, &commands);
  if (!block_fits(pk, length)) {
    pk->enc = saved;
    pack_block_start(pk);
    length = pd_codec_enc_offer(&pk->enc, tap, ts, row, rowvalid, records, &commands);
  }
  int coded = !pd_codec_is_refresh(tap);
  pack_records(pk, records, length, coded ? ts : (pk->enc.run[tap->subch].open ? run_ts : ts));
}

/* writes the open run of a subchannel */
static void pack_close(packer_t *pk, int subch)
{
  uint8_t record[PD_CODED_MAX_BYTES];
  int commands = 0;
  if (!pk->enc.run[subch].open) {
    return;
  }
  pd_codec_enc_t saved = pk->enc;
  uint64_t run_ts = pk->enc.run[subch].last_ts;
  size_t length = pd_codec_enc_close(&pk->enc, subch, record, &commands);
  if (!block_fits(pk, length)) {
    pk->enc = saved;
    pack_block_start(pk);
    length = pd_codec_enc_close(&pk->enc, subch, record, &commands);
  }
  pack_records(pk, record, length, run_ts);
}

/* writes every open run whose due time lies before itime */
static void pack_due(packer_t *pk, uint64_t itime)
{
  for (int s = 0; s < pk->num_subch; s++) {
    uint64_t due_ts;
    if (pd_codec_enc_due(&pk->enc, s, &due_ts) && ((due_ts - pk->offset) & pk->mask) <= itime) {
      pack_close(pk, s);
    }
  }
}

typedef struct {
  pd_tap_cmd_t tap;
  uint32_t row;
  int rowvalid;
} expect_row_t;

typedef struct {
  uint64_t itime;
  uint64_t last_itime;
  int last_subch;
  int wrapped;
  uint32_t open_row[PD_MAX_SUBCH][PD_CODEC_BANKS];
  uint8_t open[PD_MAX_SUBCH][PD_CODEC_BANKS];
  uint32_t next_col[PD_MAX_SUBCH];
  int seq_bank[PD_MAX_SUBCH];
  expect_row_t *rows;
  size_t nrows;
  size_t row_capacity;
} gen_t;

static void expect_row(gen_t *gen, const pd_tap_cmd_t *tap, uint32_t row, int rowvalid)
{
  if (gen->nrows == gen->row_capacity) {
    gen->row_capacity = gen->row_capacity ? 2 * gen->row_capacity : 4096;
    gen->rows = realloc(gen->rows, gen->row_capacity * sizeof(expect_row_t));
  }
  gen->rows[gen->nrows].tap = *tap;
  gen->rows[gen->nrows].row = row;
  gen->rows[gen->nrows].rowvalid = rowvalid;
  gen->nrows++;
}

static void emit_command(packer_t *pk, gen_t *gen, pd_sb_t *sb, const pd_tap_cmd_t *tap)
{
  uint64_t ts = (gen->itime + pk->offset) & pk->mask;
  int bank = pd_codec_bank_index(pd_codec_location(tap->rank, tap->bg, tap->bank));
  uint32_t row = 0;
  int rowvalid = 0;
  if (tap->cmd == PD_CMD_ACT) {
    gen->open[tap->subch][bank] = 1;
    gen->open_row[tap->subch][bank] = tap->addr;
    row = tap->addr;
  } else if (tap->cmd == PD_CMD_RD || tap->cmd == PD_CMD_WR) {
    rowvalid = gen->open[tap->subch][bank];
    row = rowvalid ? gen->open_row[tap->subch][bank] : 0;
  } else {
    row = tap->addr;
  }
  pd_sb_add_command(sb, tap, gen->itime, ts, 0);
  gen->last_itime = gen->itime;
  gen->last_subch = tap->subch;
  expect_row(gen, tap, row, rowvalid);
  pack_due(pk, gen->itime);
  pack_command(pk, tap, ts, row, rowvalid);
}

static void random_tap(gen_t *gen, int subch, int ranks, pd_tap_cmd_t *tap)
{
  memset(tap, 0, sizeof(*tap));
  tap->subch = subch;
  tap->rank = (int)rnd((uint32_t)ranks);
  tap->bg = (int)rnd(8);
  tap->bank = (int)rnd(4);
  int bank = pd_codec_bank_index(pd_codec_location(tap->rank, tap->bg, tap->bank));
  uint32_t pick = rnd(100);
  if (pick < 25) {
    tap->cmd = PD_CMD_ACT;
    tap->addr = rnd(4) ? rnd(1u << 18) : ((gen->open_row[subch][bank] + rnd(64) - 32) & 0x3ffff);
  } else if (pick < 55) {
    tap->cmd = rnd(2) ? PD_CMD_RD : PD_CMD_WR;
    tap->ap = (int)rnd(2);
    tap->addr = rnd(2048);
  } else if (pick < 65) {
    tap->cmd = PD_CMD_PREPB;
    if (rnd(3) == 0) {
      gen->open[subch][bank] = 0;
    }
  } else if (pick < 75) {
    tap->cmd = rnd(2) ? PD_CMD_MRW : PD_CMD_MRR;
    tap->addr = rnd(4) ? rnd(1u << 18) : 0;
  } else if (pick < 80) {
    /* a code outside the command table is carried as it is */
    static const int odd[] = {0, 17, 23, 31};
    tap->cmd = odd[rnd(4)];
    tap->ap = (int)rnd(2);
    tap->addr = rnd(2) ? rnd(1u << 18) : 0;
  } else {
    static const int others[] = {PD_CMD_PREAB, PD_CMD_PRESB, PD_CMD_REFAB, PD_CMD_REFSB, PD_CMD_RFMAB,
                                 PD_CMD_RFMSB, PD_CMD_SRE,   PD_CMD_SRX,   PD_CMD_PDE,   PD_CMD_PDX};
    tap->cmd = others[rnd(10)];
    tap->ap = rnd(8) == 0;
  }
}

static void advance(gen_t *gen, int ts_width)
{
  uint32_t pick = rnd(1000);
  if (pick < 300) {
    return;
  }
  if (pick < 900) {
    gen->itime += 1 + rnd(200);
  } else if (pick < 980) {
    gen->itime += 200 + rnd(70000);
  } else if (pick < 995) {
    gen->itime += rnd(1u << 30);
  } else {
    gen->itime += (ts_width > 48 ? (UINT64_C(1) << 44) : (UINT64_C(1) << 36)) + rnd(1000);
  }
}

static size_t runs_after_gap;

static int round_trip(int num_subch, int ts_width, int ranks, int steps, int seed)
{
  packer_t *pk = calloc(1, sizeof(packer_t));
  gen_t *gen = calloc(1, sizeof(gen_t));
  pd_sb_t *sb = pd_sb_create(num_subch, ts_width);
  int before = failures;
  rng_state ^= (uint64_t)seed * 0x2545f4914f6cdd1du;
  pack_init(pk, num_subch, ts_width);
  size_t lost = 0;

  for (int step = 0; step < steps; step++) {
    advance(gen, ts_width);
    int subch = (int)rnd((uint32_t)num_subch);
    uint32_t action = rnd(1000);
    /* records of one internal time go in subchannel order */
    if (gen->itime <= gen->last_itime && subch <= gen->last_subch) {
      gen->itime = gen->last_itime + 1;
    }
    pd_tap_cmd_t tap;
    if (action < 300) {
      /* sequential reads from one open bank */
      memset(&tap, 0, sizeof(tap));
      tap.subch = subch;
      int bank = gen->seq_bank[subch];
      tap.rank = bank & 0xf;
      tap.bg = (bank >> 4) & 7;
      tap.bank = (bank >> 7) & 3;
      if (!gen->open[subch][bank] || rnd(16) == 0) {
        gen->seq_bank[subch] = pd_codec_location((int)rnd((uint32_t)ranks), (int)rnd(8), (int)rnd(4));
        bank = gen->seq_bank[subch];
        tap.rank = bank & 0xf;
        tap.bg = (bank >> 4) & 7;
        tap.bank = (bank >> 7) & 3;
        tap.cmd = PD_CMD_ACT;
        tap.addr = (gen->open_row[subch][bank] + 1) & 0x3ffff;
        emit_command(pk, gen, sb, &tap);
        gen->itime += 16;
      }
      int reads = 1 + (int)rnd(12);
      uint32_t spacing = 4 + rnd(4);
      for (int k = 0; k < reads; k++) {
        tap.cmd = PD_CMD_RD;
        tap.addr = gen->next_col[subch];
        gen->next_col[subch] = (gen->next_col[subch] + 8) & 0x7ff;
        emit_command(pk, gen, sb, &tap);
        gen->itime += spacing;
      }
    } else if (action < 850) {
      random_tap(gen, subch, ranks, &tap);
      emit_command(pk, gen, sb, &tap);
    } else if (action < 920) {
      /* refreshes of one subchannel that may form runs, over ranks, banks or
         none, some longer than a run, some far apart, with commands of the
         other subchannels between them */
      memset(&tap, 0, sizeof(tap));
      tap.subch = subch;
      int step = (int)rnd(3);
      tap.cmd = PD_CMD_REFAB + (int)rnd(4);
      tap.ap = rnd(4) == 0;
      tap.bg = (int)rnd(8);
      tap.rank = step == PD_RUN_STEP_RANK ? 0 : (int)rnd((uint32_t)ranks);
      tap.bank = step == PD_RUN_STEP_BANK ? 0 : (int)rnd(4);
      int limit = step == PD_RUN_STEP_RANK ? ranks : (step == PD_RUN_STEP_BANK ? 4 : 24);
      int count = 1 + (int)rnd((uint32_t)limit);
      uint32_t spacing_pick = rnd(4);
      uint64_t spacing = spacing_pick == 0 ? 1 + rnd(15) : (spacing_pick == 1 ? 1 + rnd(65535) : 3900);
      uint64_t latest = gen->itime;
      for (int k = 0; k < count; k++) {
        pd_tap_cmd_t member = tap;
        member.rank = step == PD_RUN_STEP_RANK ? tap.rank + k : tap.rank;
        member.bank = step == PD_RUN_STEP_BANK ? tap.bank + k : tap.bank;
        uint64_t at = gen->itime;
        emit_command(pk, gen, sb, &member);
        if (num_subch > 1 && rnd(3) == 0 && spacing > 2) {
          pd_tap_cmd_t other;
          random_tap(gen, (subch + 1 + (int)rnd((uint32_t)(num_subch - 1))) % num_subch, ranks, &other);
          gen->itime = at + 1 + rnd((uint32_t)(spacing - 1));
          emit_command(pk, gen, sb, &other);
        }
        latest = gen->itime;
        gen->itime = at + spacing;
      }
      gen->itime = latest + 1;
    } else if (action < 960) {
      /* time load at phase 0 of a later clock */
    } else if (action < 960) {
      /* time load at phase 0 of a later clock */
      gen->itime = (gen->itime + 8) & ~UINT64_C(7);
      uint64_t old_ts = (gen->itime + pk->offset) & pk->mask;
      /* forward only, so that no timestamp repeats and a gap names its first command alone; the first
         load goes to just below the 48-bit wrap */
      uint64_t new_ts = (old_ts + 1 + rnd(1u << 20)) & pk->mask;
      if (!gen->wrapped) {
        new_ts = ((old_ts | ((UINT64_C(1) << 48) - 1)) - rnd(100)) & pk->mask;
        gen->wrapped = 1;
      }
      uint8_t record[PD_TIME_LOAD_BYTES];
      pack_due(pk, gen->itime);
      for (int s = 0; s < num_subch; s++) {
        pack_close(pk, s);
      }
      pd_enc_time_load(record, new_ts, old_ts);
      pd_sb_add_load(sb, gen->itime, new_ts, old_ts, 0);
      pack_other(pk, record, sizeof(record), new_ts);
      pk->offset = (new_ts - gen->itime) & pk->mask;
      pd_codec_enc_force_absolute(&pk->enc, -1);
      gen->itime++;
    } else if (action < 990) {
      /* trace FIFO loss on one subchannel */
      int count = 1 + (int)rnd(6);
      uint64_t first = (gen->itime + pk->offset) & pk->mask;
      uint64_t last = first;
      uint8_t record[PD_GAP_BYTES];
      for (int k = 0; k < count; k++) {
        random_tap(gen, subch, ranks, &tap);
        last = (gen->itime + pk->offset) & pk->mask;
        pd_sb_add_command(sb, &tap, gen->itime, last, 0);
        if (k + 1 < count) {
          gen->itime += 1 + rnd(3);
        }
      }
      pd_enc_gap(record, subch, 1, (uint32_t)count, first, last);
      pack_due(pk, (first - pk->offset) & pk->mask);
      pack_close(pk, subch);
      pack_other(pk, record, sizeof(record), first);
      pd_codec_enc_force_absolute(&pk->enc, subch);
      lost += (size_t)count;
      gen->itime++;
    } else {
      /* skid-buffer loss */
      random_tap(gen, subch, ranks, &tap);
      uint64_t ts = (gen->itime + pk->offset) & pk->mask;
      uint8_t record[PD_GAP_BYTES];
      pd_sb_add_command(sb, &tap, gen->itime, ts, 0);
      pd_enc_gap(record, subch, 0, 1, ts, ts);
      pack_due(pk, gen->itime);
      /* an open run may be written before the gap record or after it, and
         then still in the time form of its first member */
      if (rnd(2) == 0) {
        pack_close(pk, subch);
      } else if (pk->enc.run[subch].open) {
        pk->runs_after_gap++;
      }
      pack_other(pk, record, sizeof(record), ts);
      pd_codec_enc_force_absolute(&pk->enc, subch);
      lost++;
      gen->itime++;
    }
    if (pk->seq >= 1000) {
      break;
    }
  }
  for (int s = 0; s < num_subch; s++) {
    pack_close(pk, s);
  }
  size_t runs = pk->runs;
  size_t total_bytes = (pk->fill + PD_LINE_BYTES - 1) / PD_LINE_BYTES * PD_LINE_BYTES;
  size_t lines = total_bytes / PD_LINE_BYTES;

  /* from capture start, rows checked against the generator */
  pd_dec_t *dec = pd_dec_create(sb, num_subch, ts_width, "round-trip");
  pd_dec_set_codec(dec, 1);
  pd_dec_begin(dec, 1, 1, 0);
  pd_dec_keep_commands(dec, 1);
  for (size_t i = 0; i < lines; i++) {
    if (i + 1 == lines) {
      pd_dec_feed_tail(dec, pk->bytes + i * PD_LINE_BYTES);
    } else {
      pd_dec_feed_line(dec, pk->bytes + i * PD_LINE_BYTES);
    }
  }
  CHECK(pd_dec_finish(dec, 0, 0) == 0, "scoreboard errors at the end");
  CHECK(pd_dec_errors(dec) == 0, "%d decoder errors (subch %d, TsWidth %d, seed %d)", pd_dec_errors(dec), num_subch,
        ts_width, seed);
  size_t expected_commands = pk->commands;
  CHECK(pd_dec_count(dec, PD_COUNT_COMMANDS) == expected_commands, "decoded %llu commands, packed %zu",
        (unsigned long long)pd_dec_count(dec, PD_COUNT_COMMANDS), expected_commands);
  CHECK(pd_dec_count(dec, PD_COUNT_GAP_LOST_CMDS) == lost, "gaps count %llu lost commands, generated %zu",
        (unsigned long long)pd_dec_count(dec, PD_COUNT_GAP_LOST_CMDS), lost);
  CHECK(pd_dec_count(dec, PD_COUNT_ROWS_UNAVAILABLE) == 0, "rows not available from capture start");
  CHECK(pd_dec_count(dec, PD_COUNT_RUNS) == runs, "decoded %llu runs, packed %zu",
        (unsigned long long)pd_dec_count(dec, PD_COUNT_RUNS), runs);
  /* rows in command order per subchannel, because runs are written at their close */
  size_t next_row[PD_MAX_SUBCH] = {0};
  size_t matched_rows = 0;
  int row_mismatches = 0;
  pd_record_t rec;
  while (pd_dec_pop(dec, &rec)) {
    if (rec.kind != PD_KIND_COMMAND) {
      continue;
    }
    size_t *next = &next_row[rec.subch];
    while (*next < gen->nrows && gen->rows[*next].tap.subch != rec.subch) {
      (*next)++;
    }
    if (*next >= gen->nrows) {
      row_mismatches++;
      continue;
    }
    const expect_row_t *want = &gen->rows[(*next)++];
    matched_rows++;
    if (want->row != rec.row || want->rowvalid != rec.rowvalid || want->tap.cmd != rec.tap.cmd) {
      if (row_mismatches++ < 5) {
        printf("row mismatch: subch %d cmd %d row 0x%05x rv %d, expected cmd %d row 0x%05x rv %d\n", rec.subch,
               rec.tap.cmd, rec.row, rec.rowvalid, want->tap.cmd, want->row, want->rowvalid);
      }
    }
  }
  CHECK(row_mismatches == 0 && matched_rows == gen->nrows, "%d row mismatches, %zu of %zu rows", row_mismatches,
        matched_rows, gen->nrows);
  double ratio = (double)(12 * expected_commands) / (double)total_bytes;
  printf("round trip: %d subch TsWidth %d: %zu commands, %zu runs, %zu runs written after a skid gap, %zu lost, "
         "%u blocks, %zu bytes, %.2f:1\n",
         num_subch, ts_width, expected_commands, runs, pk->runs_after_gap, lost, pk->seq, total_bytes, ratio);
  runs_after_gap += pk->runs_after_gap;
  pd_dec_destroy(dec);

  /* from every later block */
  int late_failures = 0;
  for (uint32_t b = 1; b < pk->seq; b += (pk->seq > 40 ? pk->seq / 20 : 1)) {
    pd_dec_t *late = pd_dec_create(sb, num_subch, ts_width, "late");
    pd_dec_set_codec(late, 1);
    pd_dec_set_verbose(late, late_failures ? -1 : 0);
    pd_dec_begin(late, 0, 1, pk->offset_at_block[b]);
    size_t first_line = (size_t)b * PD_LINES_PER_BLOCK;
    for (size_t i = first_line; i < lines; i++) {
      if (i + 1 == lines) {
        pd_dec_feed_tail(late, pk->bytes + i * PD_LINE_BYTES);
      } else {
        pd_dec_feed_line(late, pk->bytes + i * PD_LINE_BYTES);
      }
    }
    pd_dec_finish(late, 1, 0);
    size_t want = expected_commands - pk->commands_from_block[b];
    if (pd_dec_errors(late) != 0 || pd_dec_count(late, PD_COUNT_COMMANDS) != want) {
      if (late_failures++ < 3) {
        printf("decoder from block %u: %d errors, %llu commands, expected %zu\n", b, pd_dec_errors(late),
               (unsigned long long)pd_dec_count(late, PD_COUNT_COMMANDS), want);
      }
    }
    pd_dec_destroy(late);
  }
  CHECK(late_failures == 0, "%d decoders started at a later block failed", late_failures);

  free(gen->rows);
  free(gen);
  free(pk->bytes);
  free(pk);
  pd_sb_destroy(sb);
  return failures == before;
}

/* a decoder must notice a damaged stream, a wrong context and a longer form than needed */
static void test_detects_faults(void)
{
  const int num_subch = 2;
  const int ts_width = 48;
  for (int fault = 0; fault < 6; fault++) {
    packer_t *pk = calloc(1, sizeof(packer_t));
    gen_t *gen = calloc(1, sizeof(gen_t));
    pd_sb_t *sb = pd_sb_create(num_subch, ts_width);
    pack_init(pk, num_subch, ts_width);
    pd_tap_cmd_t tap;
    size_t damaged_at = 0;
    for (int i = 0; i < 2500; i++) {
      gen->itime += 3 + rnd(20);
      random_tap(gen, i % num_subch, 2, &tap);
      if (i == 500) {
        damaged_at = pk->fill;
        if (fault == 3) {
          /* an absolute time where a delta was due */
          pd_codec_enc_force_absolute(&pk->enc, tap.subch);
        }
        if (fault == 5) {
          /* a refresh whose run is left open by the skid loss below */
          pd_tap_cmd_t refresh;
          memset(&refresh, 0, sizeof(refresh));
          refresh.subch = tap.subch;
          refresh.cmd = PD_CMD_REFAB;
          emit_command(pk, gen, sb, &refresh);
          gen->itime += 3;
        }
        if (fault >= 4) {
          uint64_t lost_ts = (gen->itime + pk->offset) & pk->mask;
          uint8_t record[PD_GAP_BYTES];
          pd_sb_add_command(sb, &tap, gen->itime, lost_ts, 0);
          pd_enc_gap(record, tap.subch, 0, 1, lost_ts, lost_ts);
          pack_other(pk, record, sizeof(record), lost_ts);
          gen->itime += 3;
          random_tap(gen, tap.subch, 2, &tap);
        }
        if (fault == 4) {
          /* a delta after a skid gap, which calls for an absolute time */
          pk->enc.absolute[tap.subch] = 0;
        } else if (fault == 5) {
          /* the open run written after the gap with an absolute time, which its first member does not have */
          pd_codec_enc_force_absolute(&pk->enc, tap.subch);
          pk->enc.run[tap.subch].first_absolute = 1;
        }
      }
      emit_command(pk, gen, sb, &tap);
    }
    if (fault == 0) {
      /* the time field of one record */
      pk->bytes[damaged_at + pd_codec_length(pk->bytes + damaged_at, 16) - 1] ^= 0x04;
    } else if (fault == 1) {
      /* the context of the second block */
      pk->bytes[PD_BLOCK_BYTES + PD_SYNC_BYTES + 8] ^= 0x01;
    } else if (fault == 2) {
      /* a record recoded with its subchannel changed */
      pk->bytes[damaged_at] ^= 0x01;
    }
    size_t lines = (pk->fill + PD_LINE_BYTES - 1) / PD_LINE_BYTES;
    pd_dec_t *dec = pd_dec_create(sb, num_subch, ts_width, "fault");
    pd_dec_set_codec(dec, 1);
    pd_dec_set_verbose(dec, -1);
    pd_dec_begin(dec, 1, 1, 0);
    for (size_t i = 0; i < lines; i++) {
      pd_dec_feed_line(dec, pk->bytes + i * PD_LINE_BYTES);
    }
    pd_dec_finish(dec, 0, 0);
    CHECK(pd_dec_errors(dec) > 0, "fault %d went unnoticed", fault);
    pd_dec_destroy(dec);
    free(gen->rows);
    free(gen);
    free(pk->bytes);
    free(pk);
    pd_sb_destroy(sb);
  }
}

int main(void)
{
  /* the testbench reads these counters by number */
  CHECK(PD_COUNT_CODED_BYTES0 == 36 && PD_COUNT_CODED_CMDS0 == 44 && PD_COUNT_CODED_RECORDS == 52 &&
          PD_COUNT_RUNS == 53 && PD_COUNT_ROWS_UNAVAILABLE == 54,
        "codec counter numbers moved");
  test_known_records();
  round_trip(1, 48, 1, 20000, 1);
  round_trip(2, 48, 2, 60000, 2);
  round_trip(2, 64, 4, 60000, 3);
  round_trip(8, 48, 16, 60000, 4);
  round_trip(8, 64, 16, 40000, 5);
  CHECK(runs_after_gap > 0, "no run was written after a skid gap");
  test_detects_faults();
  printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
