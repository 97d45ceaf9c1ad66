#include "pd_codec_model.h"

#include <stdio.h>
#include <string.h>

#define CODEC_M48    ((UINT64_C(1) << 48) - 1)
#define CODEC_ROW    0x3ffffu
#define CODEC_COLUMN 0x7ffu

static const size_t body_bytes[8] = {0, 0, 3, 2, 4, 2, 5, 5};
static const size_t time_bytes[4] = {0, 1, 2, 6};
static const int run_cmd[4] = {PD_CMD_REFAB, PD_CMD_REFSB, PD_CMD_RFMAB, PD_CMD_RFMSB};

static uint64_t ts_mask_of(int ts_width)
{
  return ts_width >= 64 ? ~UINT64_C(0) : ((UINT64_C(1) << ts_width) - 1);
}

static uint64_t load_le(const uint8_t *bytes, size_t count)
{
  uint64_t value = 0;
  for (size_t i = 0; i < count; i++) {
    value |= (uint64_t)bytes[i] << (8 * i);
  }
  return value;
}

static void store_le(uint8_t *bytes, uint64_t value, size_t count)
{
  for (size_t i = 0; i < count; i++) {
    bytes[i] = (uint8_t)(value >> (8 * i));
  }
}

int pd_codec_location(int rank, int bg, int bank)
{
  return (rank & 0xf) | ((bg & 7) << 4) | ((bank & 3) << 7);
}

int pd_codec_bank_index(int location)
{
  return location & 0x1ff;
}

static void location_fields(uint32_t location, pd_tap_cmd_t *tap)
{
  tap->rank = (int)(location & 0xf);
  tap->bg = (int)((location >> 4) & 7);
  tap->bank = (int)((location >> 7) & 3);
}

size_t pd_codec_length(const uint8_t *bytes, size_t avail)
{
  if (avail < 1) {
    return 0;
  }
  int kind = bytes[0] >> 5;
  int time_form = (bytes[0] >> 3) & 3;
  size_t length = 1 + body_bytes[kind] + time_bytes[time_form];
  if (kind == PD_CODED_COL) {
    if (avail < 4) {
      return 0;
    }
    if ((bytes[3] >> 6) == PD_ROW_PRESENT) {
      length += 3;
    }
  }
  return length;
}

static int fail(char *err, size_t err_size, const char *text)
{
  snprintf(err, err_size, "%s", text);
  return -1;
}

int pd_codec_decode(const uint8_t *bytes, pd_codec_ctx_t *ctx, pd_codec_rows_t *rows, int ts_width, int have_ref,
                    uint64_t ref, pd_coded_t *out, char *err, size_t err_size)
{
  uint64_t mask = ts_mask_of(ts_width);
  memset(out, 0, sizeof(*out));
  out->kind = bytes[0] >> 5;
  out->time_form = (bytes[0] >> 3) & 3;
  out->subch = bytes[0] & 7;
  out->length = pd_codec_length(bytes, PD_CODED_MAX_BYTES);
  if (out->kind == 0) {
    return fail(err, err_size, "not a coded record");
  }
  size_t body_length = body_bytes[out->kind];
  uint64_t body = load_le(bytes + 1, body_length);
  size_t time_at = 1 + body_length;
  uint32_t carried_row = 0;
  if (out->kind == PD_CODED_COL) {
    out->row_form = (int)((body >> 22) & 3);
    if (out->row_form == 3) {
      return fail(err, err_size, "COL record with row form 3");
    }
    if (out->row_form == PD_ROW_PRESENT) {
      uint32_t row_field = (uint32_t)load_le(bytes + time_at, 3);
      if (row_field & ~CODEC_ROW) {
        return fail(err, err_size, "COL row field has bits set above 17");
      }
      carried_row = row_field;
      time_at += 3;
    }
  }

  /* time */
  uint64_t t;
  switch (out->time_form) {
  case PD_TIME_REPEAT:
    out->delta = ctx->d;
    t = (ctx->t + ctx->d) & mask;
    break;
  case PD_TIME_SHORT:
    out->delta = bytes[time_at];
    t = (ctx->t + out->delta) & mask;
    break;
  case PD_TIME_LONG:
    out->delta = load_le(bytes + time_at, 2);
    t = (ctx->t + out->delta) & mask;
    break;
  default: {
    uint64_t low = load_le(bytes + time_at, 6);
    if (ts_width <= 48 || !have_ref) {
      t = low & mask;
    } else {
      uint64_t step = (low - (ref & CODEC_M48)) & CODEC_M48;
      if (step >> 47) {
        step |= ~CODEC_M48;
      }
      t = (ref + step) & mask;
    }
    out->delta = (t - ctx->t) & mask;
    break;
  }
  }

  pd_coded_cmd_t *cmd = &out->cmd[0];
  cmd->tap.subch = out->subch;
  cmd->ts = t;
  out->count = 1;
  switch (out->kind) {
  case PD_CODED_NEXT:
  case PD_CODED_COL: {
    uint32_t column;
    uint32_t location;
    int write;
    int ap;
    int row_form;
    if (out->kind == PD_CODED_NEXT) {
      column = (ctx->column + ctx->s) & CODEC_COLUMN;
      location = ctx->location;
      write = ctx->write;
      ap = ctx->ap;
      row_form = PD_ROW_OMITTED;
    } else {
      column = (uint32_t)(body & CODEC_COLUMN);
      location = (uint32_t)((body >> 11) & 0x1ff);
      ap = (int)((body >> 20) & 1);
      write = (int)((body >> 21) & 1);
      row_form = out->row_form;
    }
    cmd->tap.cmd = write ? PD_CMD_WR : PD_CMD_RD;
    cmd->tap.ap = ap;
    location_fields(location, &cmd->tap);
    cmd->tap.addr = column;
    int bank = pd_codec_bank_index((int)location);
    if (row_form == PD_ROW_OMITTED) {
      cmd->rowvalid = 1;
      cmd->row_available = rows->known[bank];
      cmd->row = rows->known[bank] ? rows->row[bank] : 0;
    } else if (row_form == PD_ROW_PRESENT) {
      cmd->rowvalid = 1;
      cmd->row_available = 1;
      cmd->row = carried_row;
      rows->known[bank] = 1;
      rows->row[bank] = carried_row;
    } else {
      cmd->row_available = 1;
    }
    ctx->s = (column - ctx->column) & CODEC_COLUMN;
    ctx->column = column;
    ctx->location = location;
    ctx->write = write;
    ctx->ap = ap;
    break;
  }
  case PD_CODED_ACTN:
  case PD_CODED_ACTF: {
    uint32_t location = (uint32_t)(body & 0x1ff);
    uint32_t delta;
    if (out->kind == PD_CODED_ACTN) {
      delta = (uint32_t)((body >> 10) & 0x3f);
      if (delta & 0x20) {
        delta |= ~UINT32_C(0x3f);
      }
    } else {
      delta = (uint32_t)((body >> 10) & CODEC_ROW);
      if ((body >> 28) & 0xf) {
        return fail(err, err_size, "ACTF bits 31:28 not zero");
      }
    }
    uint32_t row = (ctx->r + delta) & CODEC_ROW;
    cmd->tap.cmd = PD_CMD_ACT;
    cmd->tap.ap = (int)((body >> 9) & 1);
    location_fields(location, &cmd->tap);
    cmd->tap.addr = row;
    cmd->row = row;
    cmd->row_available = 1;
    ctx->r = row;
    rows->known[pd_codec_bank_index((int)location)] = 1;
    rows->row[pd_codec_bank_index((int)location)] = row;
    break;
  }
  case PD_CODED_CMDS:
  case PD_CODED_CMDF: {
    cmd->tap.cmd = (int)(body & 0x1f);
    cmd->tap.ap = (int)((body >> 5) & 1);
    cmd->tap.rank = (int)((body >> 6) & 0xf);
    cmd->tap.bg = (int)((body >> 10) & 7);
    cmd->tap.bank = (int)((body >> 13) & 3);
    if (out->kind == PD_CODED_CMDS) {
      if ((body >> 15) & 1) {
        return fail(err, err_size, "CMDS bit 15 not zero");
      }
      cmd->tap.addr = 0;
    } else {
      if ((body >> 33) & 0x7f) {
        return fail(err, err_size, "CMDF bits 39:33 not zero");
      }
      cmd->tap.addr = (uint32_t)((body >> 15) & CODEC_ROW);
    }
    if (cmd->tap.cmd == PD_CMD_ACT || cmd->tap.cmd == PD_CMD_RD || cmd->tap.cmd == PD_CMD_WR) {
      return fail(err, err_size, "CMDS or CMDF record carries an ACT, RD or WR");
    }
    cmd->row = cmd->tap.addr;
    cmd->row_available = 1;
    break;
  }
  default: {
    int step = (int)((body >> 2) & 3);
    int rank = (int)((body >> 5) & 0xf);
    int bank = (int)((body >> 12) & 3);
    int count = (int)((body >> 14) & 0xf) + 2;
    uint64_t spacing = (body >> 18) & 0xffff;
    if ((body >> 34) & 0x3f) {
      return fail(err, err_size, "RUN bits 39:34 not zero");
    }
    if (spacing == 0) {
      return fail(err, err_size, "RUN with spacing 0");
    }
    if (step == 3) {
      return fail(err, err_size, "RUN with step 3");
    }
    if ((step == 0 && rank + count - 1 > 15) || (step == 1 && bank + count - 1 > 3)) {
      return fail(err, err_size, "RUN members step past the last rank or bank");
    }
    out->count = count;
    for (int k = 0; k < count; k++) {
      pd_coded_cmd_t *member = &out->cmd[k];
      member->tap.subch = out->subch;
      member->tap.cmd = run_cmd[body & 3];
      member->tap.ap = (int)((body >> 4) & 1);
      member->tap.rank = step == 0 ? rank + k : rank;
      member->tap.bg = (int)((body >> 9) & 7);
      member->tap.bank = step == 1 ? bank + k : bank;
      member->tap.addr = 0;
      member->ts = (t + (uint64_t)k * spacing) & mask;
      member->row_available = 1;
    }
    break;
  }
  }

  ctx->t = out->cmd[out->count - 1].ts;
  if (out->time_form == PD_TIME_SHORT) {
    ctx->d = (uint32_t)out->delta;
  }
  return 0;
}

void pd_codec_ctx_pack(uint8_t out[PD_CONTEXT_BYTES], const pd_codec_ctx_t *ctx, int ts_width)
{
  uint64_t packed = (uint64_t)(ctx->r & CODEC_ROW) | ((uint64_t)(ctx->column & CODEC_COLUMN) << 18) |
                    ((uint64_t)(ctx->location & 0x1ff) << 29) | ((uint64_t)(ctx->write & 1) << 38) |
                    ((uint64_t)(ctx->ap & 1) << 39) | ((uint64_t)(ctx->s & CODEC_COLUMN) << 40);
  store_le(out, ctx->t & ts_mask_of(ts_width), 8);
  out[8] = (uint8_t)ctx->d;
  store_le(out + 9, packed, 7);
}

void pd_codec_ctx_unpack(const uint8_t in[PD_CONTEXT_BYTES], pd_codec_ctx_t *ctx, int ts_width)
{
  uint64_t packed = load_le(in + 9, 7);
  memset(ctx, 0, sizeof(*ctx));
  ctx->t = load_le(in, 8) & ts_mask_of(ts_width);
  ctx->d = in[8];
  ctx->r = (uint32_t)(packed & CODEC_ROW);
  ctx->column = (uint32_t)((packed >> 18) & CODEC_COLUMN);
  ctx->location = (uint32_t)((packed >> 29) & 0x1ff);
  ctx->write = (int)((packed >> 38) & 1);
  ctx->ap = (int)((packed >> 39) & 1);
  ctx->s = (uint32_t)((packed >> 40) & CODEC_COLUMN);
}

int pd_codec_ctx_equal(const pd_codec_ctx_t *a, const pd_codec_ctx_t *b)
{
  return a->t == b->t && a->d == b->d && a->r == b->r && a->column == b->column && a->location == b->location &&
         a->write == b->write && a->ap == b->ap && a->s == b->s;
}

/* encoder */

void pd_codec_enc_init(pd_codec_enc_t *enc, int num_subch, int ts_width)
{
  memset(enc, 0, sizeof(*enc));
  enc->num_subch = num_subch;
  enc->ts_width = ts_width;
  for (int s = 0; s < PD_MAX_SUBCH; s++) {
    enc->absolute[s] = 1;
  }
}

void pd_codec_enc_block_start(pd_codec_enc_t *enc)
{
  memset(enc->sent, 0, sizeof(enc->sent));
}

void pd_codec_enc_force_absolute(pd_codec_enc_t *enc, int subch)
{
  for (int s = 0; s < PD_MAX_SUBCH; s++) {
    if (subch < 0 || subch == s) {
      enc->absolute[s] = 1;
      enc->run[s].forced = 1;
    }
  }
}

static int choose_time(pd_codec_enc_t *enc, int subch, uint64_t ts, uint64_t *delta)
{
  pd_codec_ctx_t *ctx = &enc->ctx[subch];
  *delta = (ts - ctx->t) & ts_mask_of(enc->ts_width);
  if (enc->absolute[subch] || *delta >= 65536) {
    return PD_TIME_ABSOLUTE;
  }
  if (*delta == ctx->d) {
    return PD_TIME_REPEAT;
  }
  return *delta < 256 ? PD_TIME_SHORT : PD_TIME_LONG;
}

static size_t put_time(uint8_t *out, int time_form, uint64_t delta, uint64_t ts)
{
  if (time_form == PD_TIME_ABSOLUTE) {
    store_le(out, ts & CODEC_M48, 6);
  } else {
    store_le(out, delta, time_bytes[time_form]);
  }
  return time_bytes[time_form];
}

static void finish_time(pd_codec_enc_t *enc, int subch, int time_form, uint64_t delta, uint64_t last_ts)
{
  pd_codec_ctx_t *ctx = &enc->ctx[subch];
  ctx->t = last_ts & ts_mask_of(enc->ts_width);
  if (time_form == PD_TIME_SHORT) {
    ctx->d = (uint32_t)delta;
  }
  enc->absolute[subch] = 0;
}

size_t pd_codec_enc_command(pd_codec_enc_t *enc, const pd_tap_cmd_t *tap, uint64_t ts, uint32_t row, int rowvalid,
                            uint8_t *out)
{
  int subch = tap->subch;
  pd_codec_ctx_t *ctx = &enc->ctx[subch];
  pd_codec_rows_t *sent = &enc->sent[subch];
  uint32_t location = (uint32_t)pd_codec_location(tap->rank, tap->bg, tap->bank);
  int bank = pd_codec_bank_index((int)location);
  uint64_t delta;
  int time_form = choose_time(enc, subch, ts, &delta);
  int kind;
  uint64_t body = 0;
  size_t length = 1;

  if (tap->cmd == PD_CMD_RD || tap->cmd == PD_CMD_WR) {
    uint32_t column = tap->addr & CODEC_COLUMN;
    int write = tap->cmd == PD_CMD_WR;
    int row_form;
    row &= CODEC_ROW;
    if (rowvalid && sent->known[bank] && sent->row[bank] == row) {
      row_form = PD_ROW_OMITTED;
    } else {
      row_form = rowvalid ? PD_ROW_PRESENT : PD_ROW_UNKNOWN;
    }
    if (row_form == PD_ROW_OMITTED && write == ctx->write && tap->ap == ctx->ap && location == ctx->location &&
        column == ((ctx->column + ctx->s) & CODEC_COLUMN)) {
      kind = PD_CODED_NEXT;
    } else {
      kind = PD_CODED_COL;
      body = column | ((uint64_t)location << 11) | ((uint64_t)(tap->ap & 1) << 20) | ((uint64_t)write << 21) |
             ((uint64_t)row_form << 22);
      store_le(out + length, body, 3);
      length += 3;
      if (row_form == PD_ROW_PRESENT) {
        store_le(out + length, row, 3);
        length += 3;
        sent->known[bank] = 1;
        sent->row[bank] = row;
      }
    }
    ctx->s = (column - ctx->column) & CODEC_COLUMN;
    ctx->column = column;
    ctx->location = location;
    ctx->write = write;
    ctx->ap = tap->ap & 1;
  } else if (tap->cmd == PD_CMD_ACT) {
    uint32_t act_row = tap->addr & CODEC_ROW;
    uint32_t row_delta = (act_row - ctx->r) & CODEC_ROW;
    int32_t signed_delta = (row_delta & 0x20000) ? (int32_t)row_delta - 0x40000 : (int32_t)row_delta;
    body = location | ((uint64_t)(tap->ap & 1) << 9);
    if (signed_delta >= -32 && signed_delta <= 31) {
      kind = PD_CODED_ACTN;
      body |= (uint64_t)(signed_delta & 0x3f) << 10;
      store_le(out + length, body, 2);
      length += 2;
    } else {
      kind = PD_CODED_ACTF;
      body |= (uint64_t)row_delta << 10;
      store_le(out + length, body, 4);
      length += 4;
    }
    ctx->r = act_row;
    sent->known[bank] = 1;
    sent->row[bank] = act_row;
  } else {
    uint32_t addr = tap->addr & CODEC_ROW;
    body = (uint64_t)(tap->cmd & 0x1f) | ((uint64_t)(tap->ap & 1) << 5) | ((uint64_t)(tap->rank & 0xf) << 6) |
           ((uint64_t)(tap->bg & 7) << 10) | ((uint64_t)(tap->bank & 3) << 13);
    if (addr == 0) {
      kind = PD_CODED_CMDS;
      store_le(out + length, body, 2);
      length += 2;
    } else {
      kind = PD_CODED_CMDF;
      body |= (uint64_t)addr << 15;
      store_le(out + length, body, 5);
      length += 5;
    }
  }
  out[0] = (uint8_t)((kind << 5) | (time_form << 3) | (subch & 7));
  length += put_time(out + length, time_form, delta, ts);
  finish_time(enc, subch, time_form, delta, ts);
  return length;
}

size_t pd_codec_enc_run(pd_codec_enc_t *enc, const pd_tap_cmd_t *first, int step, int count, int spacing, uint64_t ts,
                        uint8_t *out)
{
  int subch = first->subch;
  int select = first->cmd - PD_CMD_REFAB;
  uint64_t delta;
  int time_form = choose_time(enc, subch, ts, &delta);
  uint64_t body = (uint64_t)(select & 3) | ((uint64_t)(step & 3) << 2) | ((uint64_t)(first->ap & 1) << 4) |
                  ((uint64_t)(first->rank & 0xf) << 5) | ((uint64_t)(first->bg & 7) << 9) |
                  ((uint64_t)(first->bank & 3) << 12) | ((uint64_t)((count - 2) & 0xf) << 14) |
                  ((uint64_t)(spacing & 0xffff) << 18);
  size_t length = 1;
  out[0] = (uint8_t)((PD_CODED_RUN << 5) | (time_form << 3) | (subch & 7));
  store_le(out + length, body, 5);
  length += 5;
  length += put_time(out + length, time_form, delta, ts);
  finish_time(enc, subch, time_form, delta, ts + (uint64_t)(count - 1) * (uint64_t)spacing);
  return length;
}

/* run forming */

int pd_codec_is_refresh(const pd_tap_cmd_t *tap)
{
  return (tap->cmd == PD_CMD_REFAB || tap->cmd == PD_CMD_REFSB || tap->cmd == PD_CMD_RFMAB ||
          tap->cmd == PD_CMD_RFMSB) &&
         (tap->addr & CODEC_ROW) == 0;
}

/* the step from one member to the next, or -1 */
static int run_step(const pd_tap_cmd_t *last, const pd_tap_cmd_t *next)
{
  if (next->rank == last->rank && next->bank == last->bank) {
    return PD_RUN_STEP_NONE;
  }
  if (next->rank == last->rank + 1 && last->rank < 15 && next->bank == last->bank) {
    return PD_RUN_STEP_RANK;
  }
  if (next->bank == last->bank + 1 && last->bank < 3 && next->rank == last->rank) {
    return PD_RUN_STEP_BANK;
  }
  return -1;
}

static int run_joins(const pd_codec_enc_t *enc, const pd_tap_cmd_t *tap, uint64_t ts)
{
  const pd_codec_run_t *run = &enc->run[tap->subch];
  if (!run->open || run->forced || !pd_codec_is_refresh(tap) || tap->cmd != run->last.cmd ||
      tap->ap != run->last.ap || tap->bg != run->last.bg) {
    return 0;
  }
  uint64_t delta = (ts - run->last_ts) & ts_mask_of(enc->ts_width);
  int step = run_step(&run->last, tap);
  if (delta == 0 || delta > PD_RUN_SPACING_MAX || step < 0) {
    return 0;
  }
  return run->count == 1 || (delta == run->spacing && step == run->step);
}

size_t pd_codec_enc_close(pd_codec_enc_t *enc, int subch, uint8_t *out, int *commands)
{
  pd_codec_run_t *run = &enc->run[subch];
  size_t length = 0;
  if (run->open) {
    int after = enc->absolute[subch];
    enc->absolute[subch] = run->first_absolute;
    if (run->count == 1) {
      length = pd_codec_enc_command(enc, &run->first, run->first_ts, 0, 0, out);
    } else {
      length = pd_codec_enc_run(enc, &run->first, run->step, run->count, (int)run->spacing, run->first_ts, out);
    }
    enc->absolute[subch] = after && run->forced;
    *commands += run->count;
  }
  memset(run, 0, sizeof(*run));
  return length;
}

size_t pd_codec_enc_offer(pd_codec_enc_t *enc, const pd_tap_cmd_t *tap, uint64_t ts, uint32_t row, int rowvalid,
                          uint8_t *out, int *commands)
{
  int subch = tap->subch;
  pd_codec_run_t *run = &enc->run[subch];
  uint64_t mask = ts_mask_of(enc->ts_width);
  *commands = 0;
  if (run_joins(enc, tap, ts)) {
    if (run->count == 1) {
      run->spacing = (uint32_t)((ts - run->last_ts) & mask);
      run->step = run_step(&run->last, tap);
    }
    run->count++;
    run->last = *tap;
    run->last_ts = ts & mask;
    return run->count == PD_RUN_MAX ? pd_codec_enc_close(enc, subch, out, commands) : 0;
  }
  size_t length = pd_codec_enc_close(enc, subch, out, commands);
  if (pd_codec_is_refresh(tap)) {
    run->open = 1;
    run->first_absolute = enc->absolute[subch];
    run->count = 1;
    run->first = *tap;
    run->last = *tap;
    run->first_ts = ts & mask;
    run->last_ts = ts & mask;
    return length;
  }
  length += pd_codec_enc_command(enc, tap, ts, row, rowvalid, out + length);
  *commands += 1;
  return length;
}

int pd_codec_enc_due(const pd_codec_enc_t *enc, int subch, uint64_t *due_ts)
{
  const pd_codec_run_t *run = &enc->run[subch];
  if (!run->open) {
    return 0;
  }
  uint64_t span = run->count > 1 ? run->spacing : PD_RUN_SPACING_MAX;
  *due_ts = (run->last_ts + span) & ts_mask_of(enc->ts_width);
  return 1;
}

/* testbench access over DPI: one encoder, one record at a time */

#define DPI_RECORD_BYTES 16

static pd_codec_enc_t dpi_enc;
static uint8_t dpi_bytes[DPI_RECORD_BYTES];

void pdcm_reset(int num_subch, int ts_width)
{
  pd_codec_enc_init(&dpi_enc, num_subch, ts_width);
}

static pd_tap_cmd_t dpi_tap(int subch, int cmd, int ap, int rank, int bg, int bank)
{
  pd_tap_cmd_t tap;
  memset(&tap, 0, sizeof(tap));
  tap.subch = subch;
  tap.cmd = cmd;
  tap.ap = ap;
  tap.rank = rank;
  tap.bg = bg;
  tap.bank = bank;
  return tap;
}

int pdcm_command(int subch, int cmd, int ap, int rank, int bg, int bank, int addr, long long ts, int row,
                 int rowvalid, int row_sent, int absolute)
{
  pd_tap_cmd_t tap = dpi_tap(subch, cmd, ap, rank, bg, bank);
  tap.addr = (uint32_t)addr;
  int bank_index = pd_codec_bank_index(pd_codec_location(rank, bg, bank));
  dpi_enc.sent[subch].known[bank_index] = (uint8_t)(row_sent != 0);
  dpi_enc.sent[subch].row[bank_index] = (uint32_t)row & CODEC_ROW;
  dpi_enc.absolute[subch] = absolute != 0;
  memset(dpi_bytes, 0, sizeof(dpi_bytes));
  return (int)pd_codec_enc_command(&dpi_enc, &tap, (uint64_t)ts, (uint32_t)row, rowvalid, dpi_bytes);
}

int pdcm_run(int subch, int cmd, int ap, int rank, int bg, int bank, int step, int count, int spacing, long long ts,
             int absolute)
{
  pd_tap_cmd_t first = dpi_tap(subch, cmd, ap, rank, bg, bank);
  dpi_enc.absolute[subch] = absolute != 0;
  memset(dpi_bytes, 0, sizeof(dpi_bytes));
  return (int)pd_codec_enc_run(&dpi_enc, &first, step, count, spacing, (uint64_t)ts, dpi_bytes);
}

int pdcm_context_byte(int subch, int index)
{
  uint8_t packed[PD_CONTEXT_BYTES];
  pd_codec_ctx_pack(packed, &dpi_enc.ctx[subch], dpi_enc.ts_width);
  return index >= 0 && index < PD_CONTEXT_BYTES ? packed[index] : -1;
}

int pdcm_byte(int index)
{
  return index >= 0 && index < DPI_RECORD_BYTES ? dpi_bytes[index] : -1;
}
