module tb_codec;

  import pd_pkg::*;

  localparam pd_cfg_t Cfg = PdDefaultCfg;
  localparam int unsigned Records = NumLanes + 1;
  localparam int unsigned Coded = CmdSendMax;
  localparam int unsigned Credits = 2 * CmdSendMax;
  localparam int unsigned LeafWidth = NumLanes + 1;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned Subch = 1;
  localparam pd_ts_t TsMask = (pd_ts_t'(1) << Cfg.TsWidth) - 1;

  logic                       clk;
  logic                       rst_n;
  logic                       capture;
  logic                       ending;
  logic                       block_start;
  logic                       flush;
  pd_rec_t      [Records-1:0] in_recs;
  logic         [Records-1:0] in_marks;
  pd_itime_t                  in_bound;
  logic                       in_ready;
  pd_rec_t      [  Coded-1:0] out_recs;
  pd_itime_t                  out_bound;
  pd_itime_t                  bound_before;
  logic         [        2:0] out_credit;
  pd_ureg_req_t               ureg_req;
  logic         [       31:0] rdata;
  logic                       load;
  pd_itime_t                  load_itime;

  pd_codec #(
      .Cfg  (Cfg),
      .Subch(Subch)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (1'b1),
      .capture_i    (capture),
      .ending_i     (ending),
      .block_start_i(block_start),
      .flush_i      (flush),
      .load_i       (load),
      .load_itime_i (load_itime),
      .in_recs_i    (in_recs),
      .in_marks_i   (in_marks),
      .in_bound_i   (in_bound),
      .in_ready_o   (in_ready),
      .out_recs_o   (out_recs),
      .out_bound_o  (out_bound),
      .out_credit_i (out_credit),
      .ureg_req_i   (ureg_req),
      .rdata_o      (rdata)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // settings
  int unsigned clocks;
  int unsigned ready_pct;
  int unsigned errors;
  int unsigned checked;
  int unsigned coded_bytes;
  int unsigned form_seen[8];
  int unsigned marks_checked;
  int unsigned restart_every;
  int unsigned restarts;
  int unsigned drain_clocks;
  bit          draining;
  bit          want_absolute;
  int unsigned load_every;
  int unsigned same_pct;
  int unsigned quiet_pct;
  int unsigned loads_idle;
  int unsigned burst_left;
  int unsigned clock_count;
  int unsigned hold_until;
  int unsigned loads_issued;
  int unsigned loads_crossed;
  int unsigned runs_before_load;

  // the C model's encoder, one record at a time
  import "DPI-C" function void pdcm_reset(input int num_subch, input int ts_width);
  import "DPI-C" function int pdcm_command(input int subch, input int cmd, input int ap,
                                           input int rank, input int bg, input int bank,
                                           input int addr, input longint ts, input int row,
                                           input int rowvalid, input int row_sent,
                                           input int absolute);
  import "DPI-C" function int pdcm_run(input int subch, input int cmd, input int ap, input int rank,
                                       input int bg, input int bank, input int step,
                                       input int count, input int spacing, input longint ts,
                                       input int absolute);
  import "DPI-C" function int pdcm_byte(input int index);
  import "DPI-C" function int pdcm_context_byte(input int subch, input int index);

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $error("%s", message);
  endfunction

  // stimulus: bundles of raw records, as the trace FIFO shows them
  typedef pd_rec_t bundle_t[$];
  bundle_t     bundles        [$];
  pd_rec_t     expected       [$];
  // Marks as the trace FIFO gives them: the first command after a skid gap
  // (expected_marks) or at or after a load, which must have an absolute time
  bit          bundle_marks   [$] [$];
  bit          bundle_loaded  [$];
  bit          load_mark;
  // the first clock in which each bundle may be shown
  int unsigned bundle_from    [$];
  bit          expected_marks [$];
  pd_itime_t   itime_now;
  pd_ts_t      offset;
  int unsigned stream_col;
  int unsigned stream_row;
  int unsigned refresh_left;
  int unsigned refresh_rank;
  int unsigned refresh_bank;
  int unsigned refresh_sb;
  int unsigned refresh_step;
  int unsigned refresh_gap;
  int unsigned spacing;
  pd_rank_t    bank_open_rank;

  function automatic pd_rec_t [NumLanes:0] format_lanes(pd_lanes_t lanes);
    pd_rec_t [NumLanes:0] recs;
    for (int lane = 0; lane < NumLanes; lane++) begin
      pd_lane_t source;
      source     = lanes[lane];
      recs[lane] = '0;
      if (!source.valid) continue;
      recs[lane].valid       = 1'b1;
      recs[lane].itime       = source.itime;
      recs[lane].ts          = source.ts;
      recs[lane].cls         = CLS_COMMAND;
      recs[lane].subch       = pd_subch_t'(Subch);
      recs[lane].len         = 6'(RawRecBytes);
      recs[lane].data[4:0]   = source.cmd;
      recs[lane].data[5]     = source.ap;
      recs[lane].data[8:6]   = pd_subch_t'(Subch);
      recs[lane].data[12:9]  = source.rank;
      recs[lane].data[15:13] = source.bg;
      recs[lane].data[17:16] = source.bank;
      if (source.cmd inside {CMD_RD, CMD_WR}) begin
        recs[lane].data[35:18] = source.row_known ? source.row : '0;
        recs[lane].data[46:36] = source.addr[10:0];
        recs[lane].data[95]    = source.row_known;
      end else begin
        recs[lane].data[35:18] = source.addr;
      end
      recs[lane].data[94:47] = source.ts[47:0];
    end
    recs[NumLanes] = '0;
    return recs;
  endfunction

  // one command of a mix of sequential streams, random accesses and refresh bursts
  function automatic pd_lane_t next_command();
    pd_lane_t lane;
    int unsigned pick;
    lane       = '0;
    lane.valid = 1'b1;
    pick       = $urandom % 100;
    if (refresh_left != 0) begin
      lane.cmd  = refresh_sb ? CMD_REFSB : CMD_REFAB;
      lane.rank = pd_rank_t'(refresh_rank);
      lane.bank = pd_bank_t'(refresh_bank);
      if (refresh_step == 0) refresh_rank++;
      else if (refresh_step == 1) refresh_bank++;
      refresh_left--;
    end else if (pick < 45) begin
      lane.cmd       = ($urandom % 10 == 0) ? CMD_WR : CMD_RD;
      lane.rank      = 0;
      lane.bg        = 2;
      lane.bank      = 1;
      stream_col     = (stream_col + 16) % 2048;
      lane.addr      = AddrWidth'(stream_col);
      lane.row_known = ($urandom % 20) != 0;
      lane.row       = RowWidth'(stream_row);
    end else if (pick < 55) begin
      lane.cmd = CMD_ACT;
      lane.rank = 0;
      lane.bg = 2;
      lane.bank = 1;
      stream_row = ($urandom % 2) ? stream_row + 1 : $urandom % (1 << RowWidth);
      lane.addr = AddrWidth'(stream_row);
    end else if (pick < 70) begin
      lane.cmd       = ($urandom % 2) ? CMD_RD : CMD_WR;
      lane.ap        = $urandom % 2;
      lane.rank      = $urandom % 2;
      lane.bg        = $urandom % 8;
      lane.bank      = $urandom % 4;
      lane.addr      = AddrWidth'($urandom % 2048);
      lane.row_known = ($urandom % 4) != 0;
      lane.row       = ($urandom % 3 == 0) ? RowWidth'(stream_row) : RowWidth'($urandom % 8);
    end else if (pick < 78) begin
      lane.cmd  = CMD_ACT;
      lane.ap   = $urandom % 2;
      lane.rank = $urandom % 2;
      lane.bg   = $urandom % 8;
      lane.bank = $urandom % 4;
      lane.addr = ($urandom % 2) ? AddrWidth'($urandom % 8) : AddrWidth'($urandom);
    end else if (pick < 80) begin
      // bursts of refreshes, some of them longer than a run and some far apart
      refresh_sb   = $urandom % 2;
      refresh_step = $urandom % 3;
      refresh_rank = $urandom % 4;
      refresh_bank = $urandom % 2;
      refresh_left = ($urandom % 3 == 0) ? 12 + $urandom % 24 : $urandom % 4;
      refresh_gap  = ($urandom % 4 == 0) ? 1 + $urandom % 3000 : 1 + $urandom % 3;
      if (refresh_step == 0 && refresh_left > 10) refresh_left = 10;
      if (refresh_step == 1) refresh_left = refresh_left % 3;
      lane.cmd  = refresh_sb ? CMD_REFSB : CMD_REFAB;
      lane.rank = pd_rank_t'(refresh_rank);
      lane.bank = pd_bank_t'(refresh_bank);
      if (refresh_step == 0) refresh_rank++;
      else if (refresh_step == 1) refresh_bank++;
    end else begin
      lane.cmd  = pd_cmd_e'(4 + $urandom % 13);
      lane.ap   = $urandom % 2;
      lane.rank = $urandom % 2;
      lane.bg   = $urandom % 8;
      lane.bank = $urandom % 4;
      lane.addr = ($urandom % 3 == 0) ? AddrWidth'($urandom) : '0;
    end
    return lane;
  endfunction

  task automatic make_bundle();
    bundle_t bundle;
    bit marks[$];
    bit loaded;
    pd_lanes_t lanes;
    pd_rec_t [NumLanes:0] recs;
    int unsigned count;
    bundle = {};
    lanes  = '0;
    if ($urandom % 40 == 0) begin
      pd_rec_t gap;
      gap       = '0;
      gap.valid = 1'b1;
      gap.itime = itime_now + 1;
      gap.ts    = (itime_now + 1 + offset) & TsMask;
      gap.cls   = CLS_GAP;
      gap.subch = pd_subch_t'(Subch);
      gap.len   = 6'd16;
      gap.data  = {$urandom, $urandom, $urandom, 8'h12};
      bundle.push_back(gap);
      expected.push_back(gap);
      marks.push_back(1'b0);
      expected_marks.push_back(1'b0);
    end
    count = $urandom % (NumLanes + 1);
    for (int lane = 0; lane < int'(count); lane++) begin
      int unsigned step;
      if (refresh_left != 0) begin
        step = refresh_gap;
      end else begin
        case ($urandom % 10)
          0: step = 1 + $urandom % 400;
          1: step = 1 + $urandom % 100000;
          default: step = spacing;
        endcase
        if ($urandom % 50 == 0) spacing = 1 + $urandom % 30;
      end
      itime_now += step;
      if ($urandom % 200 == 0) offset = {$urandom, $urandom};
      lanes[lane]       = next_command();
      lanes[lane].itime = itime_now;
      lanes[lane].ts    = (itime_now + offset) & TsMask;
    end
    recs = format_lanes(lanes);
    loaded = 1'b0;
    for (int lane = 0; lane < int'(count); lane++) begin
      bit mark;
      mark = ($urandom % 30) == 0;
      bundle.push_back(recs[lane]);
      expected.push_back(recs[lane]);
      marks.push_back(mark || (lane == 0 && load_mark));
      expected_marks.push_back(mark);
    end
    if (count != 0 && load_mark) begin
      loaded    = 1'b1;
      load_mark = 1'b0;
    end
    if (bundle.size() != 0) begin
      bundles.push_back(bundle);
      bundle_marks.push_back(marks);
      bundle_loaded.push_back(loaded);
      bundle_from.push_back(hold_until);
    end
  endtask

  // A refresh run just before a load: one member, or two or three at 24 CK.
  task automatic make_refresh_bundle();
    pd_lanes_t lanes;
    pd_rec_t [NumLanes:0] recs;
    bundle_t bundle;
    bit marks[$];
    int unsigned count;
    lanes = '0;
    count = 1 + $urandom % 3;
    for (int lane = 0; lane < int'(count); lane++) begin
      itime_now += (lane == 0) ? 1 + $urandom % 40 : 24;
      lanes[lane]       = '0;
      lanes[lane].valid = 1'b1;
      lanes[lane].cmd   = CMD_REFAB;
      lanes[lane].itime = itime_now;
      lanes[lane].ts    = (itime_now + offset) & TsMask;
    end
    recs = format_lanes(lanes);
    for (int lane = 0; lane < int'(count); lane++) begin
      bundle.push_back(recs[lane]);
      expected.push_back(recs[lane]);
      marks.push_back(lane == 0 && load_mark);
      expected_marks.push_back(1'b0);
    end
    bundles.push_back(bundle);
    bundle_marks.push_back(marks);
    bundle_loaded.push_back(load_mark);
    bundle_from.push_back(hold_until);
    load_mark = 1'b0;
  endtask

  // System-time loads. A load at phase 0 of a later clock moves the offset
  // for every command stamped from then on. As in the trace path, the load
  // reaches the codec ahead of those commands: none of them is shown, and
  // the input bound stays below the load, for four clocks. The first command
  // after it is marked.
  typedef struct {
    pd_itime_t itime;
    pd_ts_t    ts;
  } load_t;

  typedef struct {
    pd_itime_t   itime;
    int unsigned ends;
  } hold_t;

  load_t       loads_pending[$];
  hold_t       holds[$];
  bit          load_next;
  pd_itime_t   load_next_itime;

  task automatic make_load();
    load_t entry;
    pd_itime_t earliest;
    earliest = itime_now + 2;
    if (loads_pending.size() != 0 && loads_pending[$].itime + 8 > earliest)
      earliest = loads_pending[$].itime + 8;
    entry.itime = ((earliest + 7) & ~pd_itime_t'(7)) + 8 * ($urandom % 3);
    // a load of the value that the old base would read leaves the offset
    if ($urandom % 100 >= same_pct) offset = {$urandom, $urandom};
    entry.ts    = (entry.itime + offset) & TsMask;
    loads_pending.push_back(entry);
    hold_until = clock_count + 5;
    holds.push_back('{entry.itime, hold_until});
    itime_now       = entry.itime - 1;
    // a quiet tap long enough for the bound to pass the load first
    if (quiet_pct != 0 && $urandom % 100 < quiet_pct) idle_left = 7 + $urandom % 8;
    load_next       = 1'b1;
    load_next_itime = entry.itime;
    load_mark       = 1'b1;
    loads_issued++;
  endtask

  // reference decoder from the specification
  pd_ts_t        dec_t;
  logic    [7:0] dec_d;
  pd_row_t       dec_r;
  pd_col_t       dec_col;
  logic    [8:0] dec_loc;
  logic          dec_write;
  logic          dec_ap;
  pd_col_t       dec_s;
  pd_row_t       held      [int];
  pd_itime_t     last_itime;
  pd_itime_t     last_member_itime;
  pd_itime_t     crossed_itime;

  function automatic logic [95:0] raw_fields(logic [4:0] cmd, logic ap, logic [8:0] loc,
                                             pd_row_t row, pd_col_t col, pd_ts_t ts,
                                             logic row_valid);
    logic [95:0] raw;
    raw        = '0;
    raw[4:0]   = cmd;
    raw[5]     = ap;
    raw[8:6]   = pd_subch_t'(Subch);
    raw[17:9]  = {loc[8:7], loc[6:4], loc[3:0]};
    raw[35:18] = row;
    raw[46:36] = col;
    raw[94:47] = ts[47:0];
    raw[95]    = row_valid;
    return raw;
  endfunction

  task automatic check_command(logic [95:0] raw, pd_ts_t ts, bit absolute_first = 1'b0);
    pd_rec_t want;
    bit marked;
    if (expected.size() == 0) begin
      fail("coded command with nothing expected");
      return;
    end
    want   = expected.pop_front();
    marked = expected_marks.pop_front();
    last_member_itime = want.itime;
    checked++;
    if (want_absolute && !absolute_first)
      fail($sformatf("command %0d is the first after capture start or a load but has no absolute time",
                     checked));
    if (want.itime < crossed_itime)
      fail($sformatf("command %0d at %0d is written after the time-load record at %0d", checked,
                     want.itime, crossed_itime));
    want_absolute = 1'b0;
    if (marked) begin
      marks_checked++;
      if (!absolute_first)
        fail($sformatf("command %0d follows a skid gap but has no absolute time", checked));
    end
    if (want.cls != CLS_COMMAND || want.data[95:0] !== raw || (want.ts & TsMask) !== ts) begin
      fail($sformatf(
           "command %0d: expected %h ts %h, decoded %h ts %h",
           checked,
           want.data[95:0],
           want.ts & TsMask,
           raw,
           ts
           ));
    end
  endtask

  // Every byte of the record must equal the model's for the same commands:
  // the coded bytes, zeros from its length to byte 15 and the state after it
  // in bytes 16 to 31. The absolute time and the row form are taken from the
  // record, because they follow capture starts, marks, gaps and row-table
  // clears that the model is not told of.
  task automatic check_bytes(pd_rec_t rec, int model_len);
    logic [255:0] model;
    for (int index = 0; index < 16; index++) begin
      model[8*index+:8]      = 8'(pdcm_byte(index));
      model[8*(16+index)+:8] = 8'(pdcm_context_byte(Subch, index));
    end
    if (model_len != int'(rec.len) || model !== rec.data)
      fail($sformatf("record %0d: bytes %h length %0d, model %h length %0d", checked + 1,
                     rec.data, rec.len, model, model_len));
  endtask

  task automatic decode(pd_rec_t rec);
    logic [7:0] prefix;
    logic [2:0] kind;
    logic [1:0] form;
    int unsigned pos;
    int unsigned delta;
    pd_ts_t ts;
    logic [127:0] bytes;
    pd_codec_ctx_t ctx;

    // the merger writes a load's record ahead of every record at or after its time
    while (loads_pending.size() != 0 && rec.itime >= loads_pending[0].itime) begin
      crossed_itime = loads_pending[0].itime;
      dec_t         = loads_pending[0].ts;
      want_absolute = 1'b1;
      loads_crossed++;
      void'(loads_pending.pop_front());
    end

    if (rec.cls == CLS_GAP) begin
      pd_rec_t want;
      want = expected.pop_front();
      void'(expected_marks.pop_front());
      if (want.cls != CLS_GAP || want.data[127:0] !== rec.data[127:0]) fail("gap record changed");
      return;
    end
    bytes  = rec.data[127:0];
    prefix = bytes[7:0];
    kind   = prefix[7:5];
    form   = prefix[4:3];
    coded_bytes += rec.len;
    form_seen[kind]++;
    if (prefix[2:0] != 3'(Subch) || kind == 0) fail($sformatf("bad prefix %h", prefix));
    case (kind)
      1: pos = 1;
      2: pos = (bytes[8+22+:2] == 2'd1) ? 7 : 4;
      3, 5: pos = 3;
      4: pos = 5;
      default: pos = 6;
    endcase
    case (form)
      0: begin
        delta = dec_d;
        ts = (dec_t + delta) & TsMask;
      end
      1: begin
        delta = bytes[8*pos+:8];
        ts    = (dec_t + delta) & TsMask;
        dec_d = delta[7:0];
        pos += 1;
      end
      2: begin
        delta = bytes[8*pos+:16];
        ts    = (dec_t + delta) & TsMask;
        pos += 2;
      end
      default: begin
        ts = {dec_t[63:48], bytes[8*pos+:48]};
        pos += 6;
      end
    endcase
    if (pos != rec.len)
      fail($sformatf("kind %0d form %0d: length %0d, expected %0d", kind, form, rec.len, pos));
    case (kind)
      1, 2: begin
        logic    [8:0] loc;
        pd_col_t       col;
        logic          write;
        logic          ap;
        logic    [1:0] row_form;
        pd_row_t       row;
        logic          row_valid;
        if (kind == 1) begin
          loc      = dec_loc;
          col      = dec_col + dec_s;
          write    = dec_write;
          ap       = dec_ap;
          row_form = 0;
        end else begin
          col      = bytes[8+:11];
          loc      = bytes[8+11+:9];
          ap       = bytes[8+20];
          write    = bytes[8+21];
          row_form = bytes[8+22+:2];
        end
        row_valid = 1'b1;
        case (row_form)
          0: begin
            if (!held.exists(int'(loc))) fail("omitted row that the decoder does not hold");
            row = held.exists(int'(loc)) ? held[int'(loc)] : '0;
          end
          1: begin
            row = bytes[32+:18];
            held[int'(loc)] = row;
          end
          default: begin
            row       = '0;
            row_valid = 1'b0;
          end
        endcase
        check_bytes(rec, pdcm_command(Subch, write ? CMD_WR : CMD_RD, ap, loc[3:0], loc[6:4],
                                      loc[8:7], col, ts, row, row_valid, row_form == 2'd0,
                                      form == 2'd3));
        check_command(raw_fields(write ? CMD_WR : CMD_RD, ap, loc, row, col, ts, row_valid), ts,
                      form == 2'd3);
        dec_s     = col - dec_col;
        dec_col   = col;
        dec_loc   = loc;
        dec_write = write;
        dec_ap    = ap;
      end
      3, 4: begin
        logic [8:0] loc;
        pd_row_t    row;
        loc = bytes[8+:9];
        row = (kind == 3) ? dec_r + RowWidth'($signed(bytes[8+10+:6])) : dec_r + bytes[8+10+:18];
        held[int'(loc)] = row;
        dec_r = row;
        check_bytes(rec, pdcm_command(Subch, CMD_ACT, bytes[8+9], loc[3:0], loc[6:4], loc[8:7], row,
                                      ts, row, 1, 0, form == 2'd3));
        check_command(raw_fields(CMD_ACT, bytes[8+9], loc, row, '0, ts, 1'b0), ts, form == 2'd3);
      end
      5, 6: begin
        pd_row_t addr;
        addr = (kind == 6) ? bytes[8+15+:18] : '0;
        check_bytes(rec, pdcm_command(Subch, bytes[8+:5], bytes[8+5], bytes[8+6+:4], bytes[8+10+:3],
                                      bytes[8+13+:2], addr, ts, 0, 0, 0, form == 2'd3));
        check_command(raw_fields(
                      bytes[8+:5],
                      bytes[8+5],
                      {
                        bytes[8+13+:2], bytes[8+10+:3], bytes[8+6+:4]
                      },
                      addr,
                      '0,
                      ts,
                      1'b0
                      ), ts, form == 2'd3);
      end
      default: begin
        int unsigned members;
        int unsigned run_spacing;
        logic [1:0] step;
        logic [3:0] rank;
        logic [1:0] bank;
        members     = 2 + bytes[8+14+:4];
        step        = bytes[8+2+:2];
        run_spacing = bytes[8+18+:16];
        if (bytes[8+34+:6] != 0 || run_spacing == 0 || step == 2'd3) fail("bad run record");
        check_bytes(rec, pdcm_run(Subch, CMD_REFAB + bytes[8+:2], bytes[8+4], bytes[8+5+:4],
                                  bytes[8+9+:3], bytes[8+12+:2], step, members, run_spacing, ts,
                                  form == 2'd3));
        for (int member = 0; member < int'(members); member++) begin
          rank = bytes[8+5+:4] + (step == 2'd0 ? member : 0);
          bank = bytes[8+12+:2] + (step == 2'd1 ? member : 0);
          check_command(raw_fields(
                        5'(CMD_REFAB + bytes[8+:2]),
                        bytes[8+4],
                        {
                          bank, bytes[8+9+:3], rank
                        },
                        '0,
                        '0,
                        (ts + member * run_spacing) & TsMask,
                        1'b0
                        ), (ts + member * run_spacing) & TsMask, member == 0 && form == 2'd3);
        end
        ts = (ts + (members - 1) * run_spacing) & TsMask;
      end
    endcase

    // a run is placed at its close, never before its last member
    if (rec.itime < last_itime) fail($sformatf("record %0d out of order", checked));
    if (kind >= 3'd5 && rec.itime < last_member_itime)
      fail($sformatf("record %0d placed before its last command", checked));
    last_itime = rec.itime;
    dec_t = ts;

    // the context riding with the record is the state after it
    ctx   = rec.data[255:128];
    if (ctx.ts !== dec_t || ctx.delta !== dec_d || ctx.act_row !== dec_r || ctx.col !== dec_col ||
        ctx.col_loc !== dec_loc || ctx.col_write !== dec_write || ctx.col_ap !== dec_ap ||
        ctx.spacing !== dec_s || ctx.zero != 0) begin
      fail($sformatf("context after record %0d differs", checked));
    end
  endtask

  // At capture start every field of the state is zero and no row is held.
  task automatic reset_decoder();
    pdcm_reset(Cfg.NumSubch, Cfg.TsWidth);
    dec_t         = '0;
    dec_d         = '0;
    dec_r         = '0;
    dec_col       = '0;
    dec_loc       = '0;
    dec_write     = 1'b0;
    dec_ap        = 1'b0;
    dec_s         = '0;
    held.delete();
    want_absolute = 1'b1;
    crossed_itime = '0;
    loads_pending.delete();
  endtask

  // how runs were held and closed, read from the codec
  int unsigned runs_held_on;
  int unsigned runs_due;
  int unsigned runs_flushed;
  int unsigned runs_limited;

  always @(posedge clk) begin
    if (rst_n && dut.format_move) begin
      if (dut.a_valid_q && dut.held_q.valid && dut.held_next.valid &&
          dut.held_next.count > dut.held_q.count)
        runs_held_on++;
      if (!dut.a_valid_q && dut.due_passed) runs_due++;
      if (dut.held_q.valid && !dut.held_next.valid && loads_pending.size() != 0 &&
          dut.held_q.last_itime < loads_pending[0].itime &&
          dut.held_itime + 1 == loads_pending[0].itime)
        runs_before_load++;
      if (dut.flush_q && !dut.due_passed && dut.held_q.valid) runs_flushed++;
      if (dut.held_q.valid && dut.held_q.count == 5'(RunMembers - 1) && !dut.held_next.valid)
        runs_limited++;
    end
  end

  // drive
  int unsigned shown_from;
  int unsigned idle_left;
  int unsigned drained;
  pd_rec_t     received[$];
  pd_rec_t     sent[$];
  bit          taken;

  // Drive the inputs and read the outputs at the falling edge only. A change
  // in the time step of the rising edge races the codec's flip-flops, and a
  // simulator that runs the testbench first then loses a taken bundle.
  task automatic show_bundle();
    in_recs  = '0;
    in_marks = '0;
    in_bound = itime_now + 1;
    while (holds.size() != 0 && holds[0].ends <= clock_count) void'(holds.pop_front());
    if (holds.size() != 0 && in_bound >= holds[0].itime) in_bound = holds[0].itime - 1;
    load       = load_next;
    load_itime = load_next ? load_next_itime : '0;
    load_next  = 1'b0;
    if (bundles.size() != 0 && clock_count >= bundle_from[0]) begin
      for (int index = 0; index < bundles[0].size(); index++) begin
        in_recs[index]  = bundles[0][index];
        in_marks[index] = bundle_marks[0][index];
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("clocks=%d", clocks)) clocks = 20000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("restart=%d", restart_every)) restart_every = 0;
    if (!$value$plusargs("loads=%d", load_every)) load_every = 0;
    if (!$value$plusargs("same=%d", same_pct)) same_pct = 0;
    if (!$value$plusargs("quiet=%d", quiet_pct)) quiet_pct = 0;
    loads_idle       = 0;
    burst_left       = 0;
    clock_count      = 0;
    loads_issued     = 0;
    loads_crossed    = 0;
    runs_before_load = 0;
    hold_until       = 0;
    load_next        = 1'b0;
    load_next_itime  = '0;
    load_mark        = 1'b0;
    errors        = 0;
    runs_held_on  = 0;
    runs_due      = 0;
    runs_flushed  = 0;
    runs_limited  = 0;
    checked       = 0;
    marks_checked = 0;
    coded_bytes   = 0;
    itime_now     = 64'd1000;
    offset        = 64'd77;
    spacing       = 8;
    stream_col    = 0;
    stream_row    = 5;
    refresh_left  = 0;
    restarts      = 0;
    drain_clocks  = 0;
    draining      = 1'b0;
    reset_decoder();
    rst_n         = 1'b0;
    capture       = 1'b0;
    ending        = 1'b0;
    block_start   = 1'b0;
    flush         = 1'b0;
    idle_left     = 0;
    drained       = 0;
    last_itime    = '0;
    bound_before  = '0;
    out_credit    = '0;
    ureg_req      = '0;
    show_bundle();
    repeat (3) @(posedge clk);
    rst_n   = 1'b1;
    capture = 1'b1;
    for (int clock = 0; clock < int'(clocks); clock++) begin
      // Now and then capture ends and starts again. The end approaches with
      // no new bundles until every command has been decoded, then capture
      // stays off for a few clocks.
      if (restart_every != 0 && !draining && $urandom % restart_every == 0) begin
        draining     = 1'b1;
        drain_clocks = 0;
      end
      if (draining) begin
        drain_clocks++;
        if (drain_clocks == 5000) fail("the codec did not drain before the end of capture");
        itime_now += 1 + $urandom % 50;
        if (bundles.size() == 0 && expected.size() == 0 && received.size() == 0) begin
          @(negedge clk);
          show_bundle();
          block_start = 1'b0;
          flush       = 1'b0;
          out_credit  = 3'(drained);
          drained     = 0;
          capture     = 1'b0;
          ending      = 1'b0;
          repeat (1 + $urandom % 4) begin
            @(negedge clk);
            out_credit = '0;
          end
          reset_decoder();
          capture  = 1'b1;
          draining = 1'b0;
          restarts++;
        end
      end

      // now and then a quiet tap, while time goes on
      if (draining) begin
        ending = 1'b1;
      end else if (idle_left != 0) begin
        idle_left--;
        itime_now += 1 + $urandom % 2000;
      end else if ($urandom % 100 == 0) begin
        idle_left = 1 + $urandom % 20;
      end else if (load_every != 0 && (burst_left != 0 || $urandom % load_every == 0)) begin
        // a burst of one to three loads one to eight clocks apart, often
        // with a refresh run just ahead of the first
        if (burst_left == 0) begin
          burst_left = 1 + $urandom % 3;
          if ($urandom % 2) make_refresh_bundle();
          make_load();
          burst_left--;
        end else if ($urandom % 3 == 0) begin
          make_load();
          burst_left--;
        end else if ($urandom % 2 && bundles.size() < 4) begin
          make_bundle();
        end
      end else if (bundles.size() < 4) begin
        make_bundle();
      end
      @(negedge clk);
      clock_count++;
      show_bundle();
      block_start = ($urandom % 64) == 0;
      flush       = ($urandom % 100) == 0;
      // the credits of the entries freed in the clock before
      out_credit  = 3'(drained);
      drained     = 0;
      if (($urandom % 100) < ready_pct) begin
        drained = $urandom % (LeafWidth + 1);
        if ($urandom % 2) drained = LeafWidth;
        if (drained > received.size()) drained = received.size();
      end

      // what the coming edge moves
      taken = in_ready && in_recs[0].valid;
      // a marked command after a load that has already left the codec's queue
      if (taken && bundle_loaded[0] && dut.pending_valid_q == '0) loads_idle++;
      sent  = {};
      for (int index = 0; index < Coded; index++) begin
        if (out_recs[index].valid) begin
          if (index > 0 && !out_recs[index-1].valid) fail("sent records not packed");
          // a head on the wire may lie below the bound of its own clock
          if (out_recs[index].itime < bound_before) begin
            fail("record sent below the bound of the clock before");
          end
          sent.push_back(out_recs[index]);
        end
      end

      bound_before = out_bound;
      @(posedge clk);
      // a merger leaf's queue: the sent records arrive, the oldest leave
      for (int index = 0; index < int'(drained); index++) decode(received.pop_front());
      foreach (sent[index]) received.push_back(sent[index]);
      if (received.size() > Credits) fail("more records sent than credits");
      if (taken) begin
        void'(bundles.pop_front());
        void'(bundle_marks.pop_front());
        void'(bundle_loaded.pop_front());
        void'(bundle_from.pop_front());
      end
    end
    $display("tb_codec: %0d commands checked, %0d left, %0d coded bytes for %0d raw bytes",
             checked, expected.size(), coded_bytes, checked * RawRecBytes);
    $display(
        "tb_codec: records per kind NEXT %0d COL %0d ACTN %0d ACTF %0d CMDS %0d CMDF %0d RUN %0d",
        form_seen[1], form_seen[2], form_seen[3], form_seen[4], form_seen[5], form_seen[6],
        form_seen[7]);
    for (int kind = 1; kind < 8; kind++)
    if (form_seen[kind] == 0) fail($sformatf("kind %0d never seen", kind));
    if (checked < clocks / 4) fail("too few commands checked");
    $display("tb_codec: runs held on %0d, closed when due %0d, by a flush %0d, at the limit %0d",
             runs_held_on, runs_due, runs_flushed, runs_limited);
    if (runs_held_on == 0 || runs_due == 0 || runs_flushed == 0 || runs_limited == 0)
      fail("a way of holding or closing a run was never taken");
    $display("tb_codec: %0d commands after a skid gap checked", marks_checked);
    if (marks_checked == 0) fail("no command after a skid gap checked");
    if (load_every != 0) begin
      $display("tb_codec: %0d loads, %0d passed by the decoder, %0d runs closed just ahead of a load",
               loads_issued, loads_crossed, runs_before_load);
      if (loads_crossed == 0 || runs_before_load == 0)
        fail("no load was passed or no run was closed ahead of one");
      if (quiet_pct != 0) begin
        $display("tb_codec: %0d commands taken after a load that had left the queue", loads_idle);
        if (loads_idle == 0) fail("no load left the queue ahead of the next command");
      end
    end
    if (restart_every != 0) begin
      $display("tb_codec: capture restarted %0d times", restarts);
      if (restarts == 0) fail("capture was never restarted");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
