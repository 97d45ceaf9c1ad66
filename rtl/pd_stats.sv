module pd_stats #(
    parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    enable_i,
    input  pd_pkg::pd_lanes_t    [Cfg.NumSubch-1:0] lanes_i,
    input  pd_pkg::pd_margin_t                      margin_i,
    input  pd_pkg::pd_itime_t                       stamp_itime_i,
    input  pd_pkg::pd_ts_t                          stamp_ts_i,
    input  pd_pkg::pd_ureg_req_t                    ureg_req_i,
    output pd_pkg::pd_ureg_rsp_t                    ureg_rsp_o,
    output pd_pkg::pd_rec_t                         rec_o,
    output pd_pkg::pd_itime_t                       bound_o,
    input  logic                                    ready_i,
    output logic                                    window_event_o
);

  import pd_pkg::*;
  import pd_stats_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned K = Cfg.TopK;
  localparam int unsigned FillWidth = $clog2(K + 1);
  localparam int unsigned EntryWidth = $clog2(HotEntries);
  localparam int unsigned Positions = NumSubch * HotEntries;
  localparam int unsigned PosWidth = $clog2(Positions);
  localparam int unsigned WindowWidth = 22;
  localparam int unsigned HotRecBytes = 16;
  localparam int unsigned TopkRecBytes = 24;

  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [WindowWidth-1:0] window_t;
  typedef logic [PosWidth-1:0] pos_t;

  // register addresses, word index in the window
  localparam logic [UnitAddrWidth-1:0] AddrCmd = 10'h000;
  localparam logic [UnitAddrWidth-1:0] AddrStatus = 10'h001;
  localparam logic [UnitAddrWidth-1:0] AddrWindow = 10'h002;
  localparam logic [UnitAddrWidth-1:0] AddrWindowCount = 10'h003;
  localparam logic [UnitAddrWidth-1:0] AddrDumpSkips = 10'h004;
  localparam logic [UnitAddrWidth-1:0] AddrMarginBusy = 10'h005;
  localparam logic [UnitAddrWidth-1:0] AddrMarginMissed = 10'h006;
  localparam logic [UnitAddrWidth-1:0] AddrHotBusy = 10'h007;
  localparam logic [UnitAddrWidth-1:0] AddrMarginFill = 10'h008;
  localparam logic [UnitAddrWidth-1:0] AddrHotFill = 10'h009;
  localparam logic [UnitAddrWidth-1:0] AddrActDrops = 10'h010;

  // commands and window settings
  logic    write_cmd;
  logic    margin_freeze_q;
  logic    margin_clear_q;
  window_t window_q;

  assign write_cmd = ureg_req_i.write && ureg_req_i.addr == AddrCmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_freeze_q <= 1'b0;
      margin_clear_q  <= 1'b0;
      window_q        <= window_t'(DefaultWindow);
    end else begin
      margin_freeze_q <= write_cmd && ureg_req_i.wdata[0];
      margin_clear_q  <= write_cmd && ureg_req_i.wdata[1];
      if (ureg_req_i.write && ureg_req_i.addr == AddrWindow) begin
        window_q <= (ureg_req_i.wdata[WindowWidth-1:0] < window_t'(MinWindow)) ?
            window_t'(MinWindow) : ureg_req_i.wdata[WindowWidth-1:0];
      end
    end
  end

  // windows
  // The last clock of a window is held as a register, loaded from WINDOW in
  // the window's first clock. That clock is never the last, because WINDOW is
  // at least MinWindow.
  window_t        elapsed_q;
  window_t        last_q;
  logic           enable_q;
  logic           close;
  logic           dump_busy;
  logic    [31:0] window_count_q;

  assign close = enable_i && elapsed_q == last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q      <= '0;
      last_q         <= window_t'(DefaultWindow - 1);
      enable_q       <= 1'b0;
      window_count_q <= '0;
    end else begin
      enable_q <= enable_i;
      if (elapsed_q == '0) begin
        last_q <= window_q - 1'b1;
      end
      if (!enable_i || close) begin
        elapsed_q <= '0;
      end else begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      if (enable_i && !enable_q) begin
        window_count_q <= '0;
      end else if (close) begin
        window_count_q <= window_count_q + 1'b1;
      end
    end
  end

  assign window_event_o = close;

  // hot-row tables
  // The lanes are registered on entry, because they arrive from the ingress
  // across the top level. The delay from the tap to an ACT queue is not part
  // of the specification.
  pd_lanes_t   [  NumSubch-1:0]                    lanes_q;
  logic        [  NumSubch-1:0][              2:0] act_drop_inc;
  pd_hot_key_t [  NumSubch-1:0]                    read_key;
  logic        [  NumSubch-1:0][HotCountWidth-1:0] read_count;
  logic        [  NumSubch-1:0]                    closed_inexact;
  pos_t                                            walk_q;
  logic        [EntryWidth-1:0]                    walk_entry;
  pd_subch_t                                       walk_subch;

  assign walk_entry = walk_q[EntryWidth-1:0];
  assign walk_subch = pd_subch_t'({pd_subch_t'(0), walk_q} >> EntryWidth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q <= '0;
    end else begin
      lanes_q <= lanes_i;
    end
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_hotrow
    pd_hotrow u_hotrow (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (enable_i),
        .lanes_i         (lanes_q[subch]),
        .close_i         (close),
        .dump_i          (!dump_busy),
        .read_index_i    (walk_entry),
        .read_key_o      (read_key[subch]),
        .read_count_o    (read_count[subch]),
        .closed_inexact_o(closed_inexact[subch]),
        .drop_inc_o      (act_drop_inc[subch])
    );
  end

  // top-k units
  logic                    margin_valid_q;
  pd_margin_pair_t         margin_pair_q;
  pd_margin_pair_t [K-1:0] margin_store;
  fill_t                   margin_fill;
  logic                    margin_frozen;
  logic                    margin_ready;
  logic                    margin_inexact;
  logic                    margin_busy;
  logic                    margin_missed;

  logic                    hot_valid_q;
  pd_hot_pair_t            hot_pair_q;
  logic                    hot_freeze;
  logic                    hot_clear;
  pd_hot_pair_t    [K-1:0] hot_store;
  fill_t                   hot_fill;
  logic                    hot_frozen;
  logic                    hot_ready;
  logic                    hot_inexact;
  logic                    hot_busy;
  logic                    hot_missed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_valid_q <= 1'b0;
    end else begin
      margin_valid_q <= enable_i && margin_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    margin_pair_q <= '{
        value: margin_i.margin,
        tag: {margin_i.rule, margin_i.subch, margin_i.rank, margin_i.bg, margin_i.bank}
    };
  end

  pd_topk #(
      .pair_t     (pd_margin_pair_t),
      .SignedValue(1'b1),
      .K          (K),
      .VictimDepth(Cfg.VictimDepth)
  ) u_margin_topk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(margin_valid_q),
      .in_pair_i (margin_pair_q),
      .freeze_i  (margin_freeze_q),
      .clear_i   (margin_clear_q),
      .store_o   (margin_store),
      .fill_o    (margin_fill),
      .frozen_o  (margin_frozen),
      .ready_o   (margin_ready),
      .inexact_o (margin_inexact),
      .busy_o    (margin_busy),
      .missed_o  (margin_missed)
  );

  pd_topk #(
      .pair_t     (pd_hot_pair_t),
      .SignedValue(1'b0),
      .K          (K),
      .VictimDepth(Cfg.VictimDepth)
  ) u_hot_topk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(hot_valid_q),
      .in_pair_i (hot_pair_q),
      .freeze_i  (hot_freeze),
      .clear_i   (hot_clear),
      .store_o   (hot_store),
      .fill_o    (hot_fill),
      .frozen_o  (hot_frozen),
      .ready_o   (hot_ready),
      .inexact_o (hot_inexact),
      .busy_o    (hot_busy),
      .missed_o  (hot_missed)
  );

  // record slot
  // A record takes the time of the stamped clock, the one before the clock in
  // which it is loaded, so that its stamp needs no adder.
  pd_rec_t   rec_q;
  pd_rec_t   rec_d;
  logic      slot_free;
  pd_itime_t stamp_itime;
  pd_ts_t    stamp_ts;

  assign slot_free   = !rec_q.valid || ready_i;
  assign stamp_itime = stamp_itime_i;
  assign stamp_ts    = stamp_ts_i;

  function automatic pd_rec_t topk_record(logic unit, logic inexact, fill_t position,
                                          fill_t entries, logic [31:0] value, logic [31:0] tag,
                                          pd_ts_t ts, pd_itime_t itime);
    pd_rec_t rec;
    rec              = '0;
    rec.valid        = 1'b1;
    rec.itime        = itime;
    rec.ts           = ts;
    rec.cls          = CLS_STATS;
    rec.len          = 6'(TopkRecBytes);
    rec.data[7:0]    = KIND_TOPK;
    rec.data[15:8]   = {6'b0, inexact, unit};
    rec.data[23:16]  = 8'(position);
    rec.data[31:24]  = 8'(entries);
    rec.data[63:32]  = value;
    rec.data[95:64]  = tag;
    rec.data[143:96] = ts[RawTsWidth-1:0];
    return rec;
  endfunction

  // dump
  typedef enum logic [2:0] {
    DumpIdle,
    DumpClear,
    DumpWalk,
    DumpFreeze,
    DumpWait,
    DumpReport
  } dump_state_e;

  dump_state_e                     dump_state_q;
  fill_t                           hot_pos_q;
  logic                            walk_step;
  logic                            hot_report_step;
  logic                            dump_uses_slot;
  pd_hot_key_t                     walk_key;
  logic        [HotCountWidth-1:0] walk_count;
  logic                            walk_inexact;

  assign dump_busy = dump_state_q != DumpIdle;
  always_comb begin
    walk_key     = read_key[0];
    walk_count   = read_count[0];
    walk_inexact = closed_inexact[0];
    for (int subch = 1; subch < NumSubch; subch++) begin
      if (walk_subch == pd_subch_t'(subch)) begin
        walk_key     = read_key[subch];
        walk_count   = read_count[subch];
        walk_inexact = closed_inexact[subch];
      end
    end
  end

  assign walk_step       = dump_state_q == DumpWalk && slot_free;
  assign hot_report_step = dump_state_q == DumpReport && slot_free && hot_pos_q < hot_fill;
  assign dump_uses_slot  = (walk_step && walk_count != '0) || hot_report_step;
  assign hot_clear       = dump_state_q == DumpClear;
  assign hot_freeze      = dump_state_q == DumpFreeze;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_state_q <= DumpIdle;
      walk_q       <= '0;
      hot_pos_q    <= '0;
      hot_valid_q  <= 1'b0;
    end else begin
      hot_valid_q <= walk_step && walk_count != '0;
      case (dump_state_q)
        DumpIdle: begin
          if (close) begin
            dump_state_q <= DumpClear;
          end
        end
        DumpClear: begin
          walk_q       <= '0;
          dump_state_q <= DumpWalk;
        end
        DumpWalk: begin
          if (walk_step) begin
            walk_q <= walk_q + 1'b1;
            if (walk_q == pos_t'(Positions - 1)) begin
              dump_state_q <= DumpFreeze;
            end
          end
        end
        DumpFreeze: begin
          dump_state_q <= DumpWait;
        end
        DumpWait: begin
          hot_pos_q <= '0;
          if (hot_ready) begin
            dump_state_q <= DumpReport;
          end
        end
        DumpReport: begin
          if (hot_pos_q >= hot_fill) begin
            dump_state_q <= DumpIdle;
          end else if (hot_report_step) begin
            hot_pos_q <= hot_pos_q + 1'b1;
          end
        end
        default: dump_state_q <= DumpIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    hot_pair_q <= '{
        value: ~walk_count,
        tag: {walk_subch, walk_key.rank, walk_key.bg, walk_key.bank, walk_key.row}
    };
  end

  // margin report
  typedef enum logic [1:0] {
    MarginIdle,
    MarginWait,
    MarginReport
  } margin_state_e;

  margin_state_e margin_state_q;
  fill_t         margin_pos_q;
  logic          margin_step;

  assign margin_step = margin_state_q == MarginReport && slot_free && !dump_uses_slot &&
                       margin_pos_q < margin_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_state_q <= MarginIdle;
      margin_pos_q   <= '0;
    end else if (margin_clear_q) begin
      margin_state_q <= MarginIdle;
    end else begin
      case (margin_state_q)
        MarginIdle: begin
          if (margin_freeze_q && !margin_frozen) begin
            margin_state_q <= MarginWait;
          end
        end
        MarginWait: begin
          margin_pos_q <= '0;
          if (margin_ready) begin
            margin_state_q <= MarginReport;
          end
        end
        MarginReport: begin
          if (margin_pos_q >= margin_fill) begin
            margin_state_q <= MarginIdle;
          end else if (margin_step) begin
            margin_pos_q <= margin_pos_q + 1'b1;
          end
        end
        default: margin_state_q <= MarginIdle;
      endcase
    end
  end

  // next record
  pd_hot_pair_t    hot_entry;
  pd_margin_pair_t margin_entry;

  always_comb begin
    hot_entry    = hot_store[0];
    margin_entry = margin_store[0];
    for (int entry = 1; entry < K; entry++) begin
      if (hot_pos_q == fill_t'(entry)) begin
        hot_entry = hot_store[entry];
      end
      if (margin_pos_q == fill_t'(entry)) begin
        margin_entry = margin_store[entry];
      end
    end
  end

  always_comb begin
    rec_d = rec_q;
    if (ready_i) begin
      rec_d.valid = 1'b0;
    end
    if (walk_step && walk_count != '0) begin
      rec_d              = '0;
      rec_d.valid        = 1'b1;
      rec_d.itime        = stamp_itime;
      rec_d.ts           = stamp_ts;
      rec_d.cls          = CLS_STATS;
      rec_d.subch        = walk_subch;
      rec_d.len          = 6'(HotRecBytes);
      rec_d.data[7:0]    = KIND_HOTROW;
      rec_d.data[15:8]   = {walk_key.rank, walk_inexact, walk_subch};
      rec_d.data[23:16]  = {3'b0, walk_key.bank, walk_key.bg};
      rec_d.data[31:24]  = 8'(walk_entry);
      rec_d.data[55:32]  = 24'(walk_key.row);
      rec_d.data[79:56]  = walk_count;
      rec_d.data[127:80] = stamp_ts[RawTsWidth-1:0];
    end else if (hot_report_step) begin
      rec_d = topk_record(
        1'b1,
        hot_inexact,
        hot_pos_q,
        hot_fill,
        32'(HotCountWidth'(~hot_entry.value)),
        32'(hot_entry.tag),
        stamp_ts,
        stamp_itime
      );
    end else if (margin_step) begin
      rec_d = topk_record(
        1'b0,
        margin_inexact,
        margin_pos_q,
        margin_fill,
        32'(margin_entry.value),
        32'(margin_entry.tag),
        stamp_ts,
        stamp_itime
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '0;
    end else begin
      rec_q <= rec_d;
    end
  end

  // The bound is registered, so it trails by a clock. A new record takes
  // the stamp of its clock, which no earlier stamp exceeds.
  pd_itime_t bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else begin
      bound_q <= (rec_q.valid && !ready_i) ? rec_q.itime : stamp_itime_i;
    end
  end

  assign rec_o   = rec_q;
  assign bound_o = bound_q;

  // counters
  logic [             31:0]       dump_skips;
  logic [             31:0]       margin_busy_count;
  logic [             31:0]       margin_missed_count;
  logic [             31:0]       hot_busy_count;
  logic [     NumSubch-1:0][31:0] act_drops;

  logic                           write_any;
  logic [UnitAddrWidth-1:0]       write_addr;

  assign write_any  = ureg_req_i.write;
  assign write_addr = ureg_req_i.addr;

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (1)
  ) u_dump_skips (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(write_any && write_addr == AddrDumpSkips),
      .inc_i  (close && dump_busy),
      .count_o(dump_skips)
  );

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (1)
  ) u_margin_busy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(write_any && write_addr == AddrMarginBusy),
      .inc_i  (margin_busy),
      .count_o(margin_busy_count)
  );

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (1)
  ) u_margin_missed (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(write_any && write_addr == AddrMarginMissed),
      .inc_i  (margin_missed),
      .count_o(margin_missed_count)
  );

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (1)
  ) u_hot_busy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(write_any && write_addr == AddrHotBusy),
      .inc_i  (hot_busy),
      .count_o(hot_busy_count)
  );

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_act_drops
    pd_sat_counter #(
        .CountWidth(32),
        .IncWidth  (3)
    ) u_act_drops (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(write_any && write_addr == AddrActDrops + UnitAddrWidth'(subch)),
        .inc_i  (act_drop_inc[subch]),
        .count_o(act_drops[subch])
    );
  end

  // register read
  pd_margin_pair_t margin_read;
  pd_hot_pair_t    hot_read;

  always_comb begin
    margin_read = margin_store[0];
    hot_read    = hot_store[0];
    for (int entry = 1; entry < K; entry++) begin
      if (ureg_req_i.addr[6:1] == 6'(entry)) begin
        margin_read = margin_store[entry];
        hot_read    = hot_store[entry];
      end
    end
  end

  pd_ureg_rsp_t rsp_d;

  always_comb begin
    automatic logic [UnitAddrWidth-1:0] addr = ureg_req_i.addr;
    automatic int unsigned entry = int'(addr[6:1]);
    rsp_d = '{hit: 1'b1, rdata: '0};
    casez (addr)
      AddrCmd: rsp_d.rdata = '0;
      AddrStatus: begin
        rsp_d.rdata[5:0] = {
          dump_busy, hot_inexact, hot_ready, margin_inexact, margin_ready, margin_frozen
        };
      end
      AddrWindow: rsp_d.rdata = 32'(window_q);
      AddrWindowCount: rsp_d.rdata = window_count_q;
      AddrDumpSkips: rsp_d.rdata = dump_skips;
      AddrMarginBusy: rsp_d.rdata = margin_busy_count;
      AddrMarginMissed: rsp_d.rdata = margin_missed_count;
      AddrHotBusy: rsp_d.rdata = hot_busy_count;
      AddrMarginFill: rsp_d.rdata = 32'(margin_fill);
      AddrHotFill: rsp_d.rdata = 32'(hot_fill);
      // ACT_DROPS, then the two reports
      10'b00_0001_0???: begin
        if (int'(addr[2:0]) < NumSubch) begin
          rsp_d.rdata = act_drops[addr[2:0]];
        end
      end
      10'b01_0???_????: begin
        if (entry < K && fill_t'(entry) < margin_fill) begin
          rsp_d.rdata = addr[0] ? 32'(margin_read.tag) : 32'(margin_read.value);
        end
      end
      10'b01_1???_????: begin
        if (entry < K && fill_t'(entry) < hot_fill) begin
          rsp_d.rdata = addr[0] ? 32'(hot_read.tag) : 32'(HotCountWidth'(~hot_read.value));
        end
      end
      default: rsp_d.hit = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ureg_rsp_o <= '0;
    end else begin
      ureg_rsp_o <= rsp_d;
    end
  end

  logic unused;
  assign unused = ^{hot_frozen, hot_missed, ureg_req_i.read, ureg_req_i.wdata[31:WindowWidth],
                    margin_i.ts};

`ifndef SYNTHESIS
  initial begin
    assert (K >= 4 && K <= 64);
    assert (Positions + 2 * Cfg.VictimDepth + K + 8 < MinWindow);
  end

  ap_rec_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_q.valid && !ready_i |=> rec_q.valid && $stable(
      rec_q
  ));

  ap_stamp_above_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_d.valid && !(rec_q.valid && !ready_i) |-> rec_d.itime >= bound_o);

  ap_bound_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> bound_o >= $past(bound_o));

  ap_hot_never_missed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hot_missed);

  ap_hot_fed_once_a_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hot_valid_q |-> dump_state_q inside {DumpWalk, DumpFreeze});

  ap_window_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_q >= window_t'(MinWindow));
`endif

endmodule
