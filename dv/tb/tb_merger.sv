module tb_merger #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
);

  import pd_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned Events = NumLanes + 1;
  localparam int unsigned SkidDepth = Cfg.SkidDepth;
  localparam int unsigned MergeOut = merge_out(Cfg.NumSubch);
  localparam int unsigned ViolDelay = 3;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned GapField = 65535;
  localparam int unsigned NumSources = 5;
  localparam pd_ts_t TsMask = (Cfg.TsWidth >= TsMaxWidth) ? '1 : ((pd_ts_t'(1) << Cfg.TsWidth) - 1);

  // design under test
  logic                                    clk;
  logic                                    rst_n;
  logic                                    capture;
  pd_lanes_t [   NumSubch-1:0]             lanes;
  pd_drop_t  [   NumSubch-1:0]             drops;
  pd_itime_t [   NumSubch-1:0]             released;
  pd_viol_t  [   NumSubch-1:0][NumLanes:0] viol;
  pd_itime_t [   NumSubch-1:0]             viol_wm;
  pd_rec_t                                 tl_rec;
  pd_itime_t                               now;
  pd_ts_t                                  stamp_ts;
  logic                                    sw_trigger;
  pd_rec_t                                 seq_rec;
  pd_itime_t                               seq_bound;
  pd_rec_t                                 stats_rec;
  pd_itime_t                               stats_bound;
  logic                                    stats_ready;
  pd_rec_t   [MergeOut-1:0]             out_recs;
  logic                                    out_valid;
  logic                                    out_ready;
  logic      [   NumSubch-1:0][       7:0] trace_drop_inc;
  logic      [            7:0]             side_drop_inc;
  logic                                    gap_event;

  pd_trace_path #(
    .Cfg(Cfg)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .capture_i       (capture),
    .intake_i        (capture),
    .ending_i        (1'b0),
    .codec_i         (1'b0),
    .block_start_i   (1'b0),
    .flush_i         (1'b0),
    .ureg_req_i      ('0),
    .ureg_rsp_o      (),
    .lanes_i         (lanes),
    .drop_i          (drops),
    .released_i      (released),
    .viol_i          (viol),
    .viol_wm_i       (viol_wm),
    .tl_rec_i        (tl_rec),
    .now_i           (now),
    .stamp_ts_i      (stamp_ts),
    .sw_trigger_i    (sw_trigger),
    .seq_trig_rec_i  (seq_rec),
    .seq_trig_bound_i(seq_bound),
    .stats_rec_i     (stats_rec),
    .stats_bound_i   (stats_bound),
    .stats_ready_o   (stats_ready),
    .out_recs_o      (out_recs),
    .out_valid_o     (out_valid),
    .out_ready_i     (out_ready),
    .out_bound_o     (),
    .trace_drop_inc_o(trace_drop_inc),
    .side_drop_inc_o (side_drop_inc),
    .gap_event_o     (gap_event)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // scenario settings, from plusargs
  string           mode;
  int unsigned     run_clocks;
  int unsigned     density;
  int unsigned     release_pct;
  int unsigned     viol_pct;
  int unsigned     trig_pct;
  int unsigned     seq_pct;
  int unsigned     seq_lag;
  int unsigned     stats_pct;
  int unsigned     stats_lag;
  int unsigned     load_pct;
  int unsigned     ready_pct;
  int unsigned     stall_pct;
  int unsigned     stall_clocks;
  int unsigned     stall_at;
  int unsigned     lanes_per_clock;
  int unsigned     active_subch;
  int unsigned     jump_pct;
  int unsigned     wm_lag;
  int unsigned     release_lag;
  int unsigned     capture_off_pct;
  int unsigned     reset_at;
  int unsigned     expect_no_loss;
  int unsigned     min_rate;
  int unsigned     max_latency;
  longint unsigned time_base;

  // checking state
  int unsigned     clock_index;
  int unsigned     errors;

  function automatic void fail(string message);
    errors++;
    $error("clock %0d: %s", clock_index, message);
  endfunction

  function automatic int unsigned chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // record formats, as the specification gives them
  function automatic pd_rec_t raw_record(pd_lane_t lane, int unsigned subch);
    pd_rec_t rec;
    logic    column;
    column          = lane.cmd inside {CMD_RD, CMD_WR};
    rec             = '0;
    rec.valid       = 1'b1;
    rec.itime       = lane.itime;
    rec.ts          = lane.ts;
    rec.cls         = CLS_COMMAND;
    rec.subch       = pd_subch_t'(subch);
    rec.len         = 6'd12;
    rec.data[4:0]   = lane.cmd;
    rec.data[5]     = lane.ap;
    rec.data[8:6]   = 3'(subch);
    rec.data[12:9]  = lane.rank;
    rec.data[15:13] = lane.bg;
    rec.data[17:16] = lane.bank;
    if (lane.cmd == CMD_ACT) begin
      rec.data[35:18] = lane.addr;
    end else if (column) begin
      rec.data[35:18] = lane.row_known ? lane.row : '0;
      rec.data[46:36] = lane.addr[10:0];
      rec.data[95]    = lane.row_known;
    end else begin
      rec.data[35:18] = lane.addr;
    end
    if (!(lane.cmd inside {[CMD_ACT:CMD_PDX]})) begin
      rec.data[4:0]   = 5'd31;
      rec.data[40:36] = lane.cmd;
    end
    rec.data[94:47] = lane.ts[47:0];
    return rec;
  endfunction

  function automatic pd_rec_t violation_record(pd_viol_t event_in);
    pd_rec_t rec;
    rec               = '0;
    rec.valid         = 1'b1;
    rec.itime         = event_in.second_itime;
    rec.ts            = event_in.second_ts;
    rec.cls           = CLS_VIOLATION;
    rec.subch         = event_in.subch;
    rec.len           = 6'd32;
    rec.data[7:0]     = 8'h14;
    rec.data[15:8]    = 8'(event_in.rule);
    rec.data[18:16]   = event_in.subch;
    rec.data[19]      = event_in.straddle;
    rec.data[23:20]   = event_in.rank;
    rec.data[26:24]   = event_in.bg;
    rec.data[28:27]   = event_in.bank;
    rec.data[95:32]   = event_in.others;
    rec.data[143:96]  = event_in.first_ts[47:0];
    rec.data[191:144] = event_in.second_ts[47:0];
    rec.data[215:192] = event_in.measured;
    rec.data[239:216] = event_in.programmed;
    rec.data[247:240] = 8'(event_in.first_cmd);
    rec.data[255:248] = 8'(event_in.second_cmd);
    return rec;
  endfunction

  function automatic pd_rec_t trigger_record(pd_itime_t itime, pd_ts_t ts);
    pd_rec_t rec;
    rec             = '0;
    rec.valid       = 1'b1;
    rec.itime       = itime;
    rec.ts          = ts;
    rec.cls         = CLS_TRIGGER;
    rec.len         = 6'd16;
    rec.data[7:0]   = 8'h15;
    rec.data[79:32] = ts[47:0];
    return rec;
  endfunction

  // The sequencer's and the statistics units' layouts are their own; these
  // records only need to be told apart.
  function automatic pd_rec_t seq_record(pd_itime_t itime, pd_ts_t ts);
    pd_rec_t rec;
    rec              = trigger_record(itime, ts);
    rec.data[15:8]   = 8'd1;
    rec.data[23:16]  = 8'($urandom);
    rec.data[127:80] = 48'({$urandom, $urandom});
    return rec;
  endfunction

  function automatic pd_rec_t stats_record(pd_itime_t itime);
    pd_rec_t rec;
    rec            = '0;
    rec.valid      = 1'b1;
    rec.itime      = itime;
    rec.ts         = (itime + offset_now) & TsMask;
    rec.cls        = CLS_STATS;
    rec.len        = 6'd16 + 6'($urandom % 17);
    rec.data       = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    rec.data[7:0]  = 8'h16 + 8'($urandom % 2);
    return rec;
  endfunction

  function automatic pd_rec_t load_record(pd_itime_t itime, pd_ts_t new_ts, pd_ts_t old_ts);
    pd_rec_t rec;
    rec               = '0;
    rec.valid         = 1'b1;
    rec.itime         = itime;
    rec.ts            = new_ts;
    rec.cls           = CLS_TIME_LOAD;
    rec.len           = 6'd24;
    rec.data[7:0]     = 8'h13;
    rec.data[127:64]  = new_ts;
    rec.data[191:128] = old_ts;
    return rec;
  endfunction

  // Reference: every record offered while capturing waits in a queue per
  // internal time, so the lowest key is always the first one.
  pd_rec_t pending[longint unsigned][$];
  longint unsigned pending_count;
  longint unsigned offered_clock[longint unsigned];

  // what the reference found missing, by gap source and subchannel
  pd_rec_t lost[NumSources][NumSubch][$];
  pd_rec_t gaps[NumSources][NumSubch][$];
  pd_rec_t skid_lost[NumSubch][$];

  function automatic logic [5:0] order_tag(pd_rec_t rec);
    return {rec.cls, rec.subch};
  endfunction

  function automatic int unsigned source_of(pd_rec_t rec);
    case (rec.cls)
      CLS_COMMAND:   return 1;
      CLS_VIOLATION: return 2;
      CLS_STATS:     return 4;
      default:       return 3;
    endcase
  endfunction

  function automatic void offer(pd_rec_t rec);
    pending[rec.itime].push_back(rec);
    pending_count++;
  endfunction

  function automatic void mark_lost(pd_rec_t rec);
    int unsigned source;
    source = source_of(rec);
    if (source >= 3) begin
      lost[source][0].push_back(rec);
    end else begin
      lost[source][rec.subch].push_back(rec);
    end
  endfunction

  // records below the key can no longer come out, so they were lost
  function automatic void settle_below(pd_itime_t itime, logic [5:0] tag);
    longint unsigned key;
    while (pending.first(
        key
    ) && key <= itime) begin
      pd_rec_t keep[$];
      pd_rec_t held[$];
      held = pending[key];
      foreach (held[index]) begin
        if (key < itime || order_tag(held[index]) < tag) begin
          mark_lost(held[index]);
          pending_count--;
        end else begin
          keep.push_back(held[index]);
        end
      end
      if (keep.size() == 0) begin
        pending.delete(key);
      end else begin
        pending[key] = keep;
        break;
      end
    end
  endfunction

  // output side
  longint unsigned                  out_total;
  longint unsigned                  out_class          [       8];
  longint unsigned                  gap_total;
  longint unsigned                  gap_events;
  longint unsigned                  base_jumps;
  longint unsigned                  base_steps;
  longint unsigned                  trace_drop_total   [NumSubch];
  longint unsigned                  side_drop_total;
  logic            [ITimeWidth+5:0] last_key;
  longint unsigned                  latency_sum;
  longint unsigned                  latency_count;
  longint unsigned                  latency_min;
  longint unsigned                  latency_max;
  longint unsigned                  out_window_records;
  longint unsigned                  out_window_clocks;
  logic                             measuring;

  function automatic void take_output(pd_rec_t rec);
    logic [ITimeWidth+5:0] key;
    key = {rec.itime, rec.cls, rec.subch};
    if (key < last_key) begin
      fail($sformatf(
           "record out of order: itime %0d class %0d subchannel %0d after itime %0d",
           rec.itime,
           rec.cls,
           rec.subch,
           last_key[ITimeWidth+5:6]
           ));
    end
    last_key = key;
    out_total++;
    out_class[rec.cls]++;
    if (rec.cls == CLS_GAP) begin
      int unsigned source;
      source = rec.data[13:11];
      gap_total++;
      if (rec.data[7:0] != 8'h12 || rec.len != 6'd16 || source > 3 || rec.data[10:8] != rec.subch) begin
        fail($sformatf("malformed gap record %h", rec.data[127:0]));
      end else begin
        gaps[source][rec.subch].push_back(rec);
      end
      return;
    end
    settle_below(rec.itime, order_tag(rec));
    begin
      logic found;
      found = 1'b0;
      if (pending.exists(rec.itime)) begin
        pd_rec_t held[$];
        held = pending[rec.itime];
        foreach (held[index]) begin
          if (held[index] == rec) begin
            pending[rec.itime].delete(index);
            pending_count--;
            found = 1'b1;
            break;
          end
        end
        if (pending[rec.itime].size() == 0) begin
          pending.delete(rec.itime);
        end
      end
      if (!found) begin
        fail($sformatf(
             "unexpected record: itime %0d class %0d subchannel %0d data %h",
             rec.itime,
             rec.cls,
             rec.subch,
             rec.data
             ));
      end else if (rec.cls == CLS_COMMAND && offered_clock.exists(rec.itime * 8 + rec.subch)) begin
        longint unsigned latency;
        latency = clock_index - offered_clock[rec.itime*8+rec.subch];
        offered_clock.delete(rec.itime * 8 + rec.subch);
        latency_sum += latency;
        latency_count++;
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        for (int slot = 0; slot < MergeOut; slot++) begin
          if (out_recs[slot].valid) begin
            take_output(out_recs[slot]);
            if (measuring) out_window_records++;
          end
        end
      end
      if (measuring) out_window_clocks++;
      for (int subch = 0; subch < NumSubch; subch++) begin
        trace_drop_total[subch] += trace_drop_inc[subch];
      end
      side_drop_total += side_drop_inc;
      gap_events += gap_event;
      if (stats_rec.valid && stats_ready) begin
        if (capture) offer(stats_rec);
        stats_taken = 1'b1;
      end
      base_jumps += dut.u_merger.jump;
      base_steps += dut.u_merger.step;
    end
  end

  // Losses are covered by gap records of their source and subchannel, in
  // order. Parts of one run carry the same first record.
  function automatic void check_cover(string name, pd_rec_t missing[$], pd_rec_t covers[$]);
    int unsigned next;
    int unsigned index;
    next  = 0;
    index = 0;
    while (index < covers.size()) begin
      longint unsigned count;
      pd_rec_t first;
      first = covers[index];
      count = 0;
      while (index < covers.size() && covers[index].itime == first.itime) begin
        count += covers[index].data[31:16];
        if (covers[index].data[31:16] == 0) fail($sformatf("%s gap with count zero", name));
        if (covers[index].data[79:32] != first.data[79:32])
          fail($sformatf("%s parts disagree", name));
        index++;
      end
      if (next + count > missing.size()) begin
        fail($sformatf(
             "%s gap at itime %0d counts %0d, only %0d lost records left",
             name,
             first.itime,
             count,
             missing.size() - next
             ));
        return;
      end
      if (missing[next].itime != first.itime || first.data[79:32] != missing[next].ts[47:0]) begin
        fail($sformatf(
             "%s gap at itime %0d, first lost record at itime %0d",
             name,
             first.itime,
             missing[next].itime
             ));
      end
      if (covers[index-1].data[127:80] != missing[next+count-1].ts[47:0]) begin
        fail($sformatf(
             "%s gap at itime %0d: last ts %h, lost %h",
             name,
             first.itime,
             covers[index-1].data[127:80],
             missing[next+count-1].ts[47:0]
             ));
      end
      next += count;
    end
    if (next != missing.size()) begin
      fail($sformatf(
           "%s: %0d records lost without a gap record, first at itime %0d",
           name,
           missing.size() - next,
           missing[next].itime
           ));
    end
  endfunction

  // ingress model: tap arrivals, a skid buffer, lanes released in order
  pd_lane_t        skid               [NumSubch] [$];
  pd_viol_t        viol_due           [NumSubch] [$];
  longint unsigned viol_due_clock     [NumSubch] [$];
  pd_itime_t       released_history   [NumSubch] [$];
  pd_ts_t          offset_now;
  pd_ts_t          stamp_next;
  logic            load_pending;
  pd_rec_t         load_next;
  longint unsigned offered_total;
  longint unsigned offered_class      [       8];
  longint unsigned skid_dropped_total;

  function automatic pd_lane_t random_lane(pd_itime_t itime);
    pd_lane_t lane;
    lane           = '0;
    lane.valid     = 1'b1;
    if ($urandom % 16 == 0) begin
      lane.cmd = pd_cmd_e'(5'($urandom_range(1) ? 0 : $urandom_range(31, 17)));
    end else begin
      lane.cmd = pd_cmd_e'(1 + $urandom % 16);
    end
    lane.ap        = 1'($urandom);
    lane.rank      = 4'($urandom);
    lane.bg        = 3'($urandom);
    lane.bank      = 2'($urandom);
    lane.addr      = 18'($urandom);
    lane.itime     = itime;
    lane.ts        = (itime + offset_now) & TsMask;
    lane.row_known = 1'($urandom);
    lane.row       = 18'($urandom);
    return lane;
  endfunction

  function automatic pd_viol_t random_violation(int unsigned subch, pd_itime_t itime, pd_ts_t ts);
    pd_viol_t event_out;
    event_out              = '0;
    event_out.valid        = 1'b1;
    event_out.rule         = pd_rule_e'($urandom % NumRules);
    event_out.others       = {$urandom, $urandom};
    event_out.subch        = pd_subch_t'(subch);
    event_out.rank         = 4'($urandom);
    event_out.bg           = 3'($urandom);
    event_out.bank         = 2'($urandom);
    event_out.first_cmd    = pd_cmd_e'($urandom % 17);
    event_out.second_cmd   = pd_cmd_e'($urandom % 17);
    event_out.second_itime = itime;
    event_out.first_itime  = itime - ($urandom % 100);
    event_out.second_ts    = ts;
    event_out.first_ts     = (ts - ($urandom % 100)) & TsMask;
    event_out.straddle     = 1'($urandom);
    event_out.measured     = 24'($urandom);
    event_out.programmed   = 24'($urandom);
    return event_out;
  endfunction

  int unsigned     stall_left;
  logic            stats_taken;
  pd_itime_t       seq_last;
  logic            load_judged;
  pd_rec_t         load_judge;
  pd_rec_t         trigger_judge       [$];
  longint unsigned trigger_judge_clock [$];

  // drive one clock of inputs; called just after a falling edge
  task automatic drive_clock(logic active);
    pd_itime_t clock_time;
    clock_time = time_base + 8 * longint'(clock_index);
    now        = clock_time;

    // capture and the packer
    if (capture && active && chance(capture_off_pct)) begin
      capture = 1'b0;
    end else if (!capture && chance(20)) begin
      capture = 1'b1;
    end
    if (!active) begin
      capture = 1'b1;
    end
    if (stall_left != 0) begin
      stall_left--;
      out_ready = 1'b0;
    end else if (active && (chance(stall_pct) || clock_index == stall_at)) begin
      stall_left = stall_clocks;
      out_ready  = 1'b0;
    end else begin
      out_ready = active ? chance(ready_pct) : 1'b1;
    end

    // A record stamped in clock p is kept when capture is on in clock p + 2,
    // which is when a load enters its queue and when a trigger's flag is read.
    if (load_judged) begin
      if (capture) offer(load_judge);
      load_judged = 1'b0;
    end
    while (trigger_judge.size() != 0 && trigger_judge_clock[0] <= clock_index) begin
      if (capture) offer(trigger_judge[0]);
      void'(trigger_judge.pop_front());
      void'(trigger_judge_clock.pop_front());
    end

    // a load shows the next clock, in the base it sets for this one
    tl_rec = '0;
    if (load_pending) begin
      tl_rec       = load_next;
      load_judge   = load_next;
      load_judged  = 1'b1;
      load_pending = 1'b0;
    end
    stamp_ts = stamp_next;
    if (active && chance(load_pct)) begin
      pd_ts_t new_ts;
      pd_ts_t old_ts;
      new_ts       = {$urandom, $urandom} & TsMask;
      old_ts       = (clock_time + offset_now) & TsMask;
      load_next    = load_record(clock_time, new_ts, old_ts);
      load_pending = 1'b1;
      offset_now   = (new_ts - clock_time) & TsMask;
    end

    // the stamp of this clock shows in the next, with this clock's load applied
    stamp_next = (clock_time + offset_now) & TsMask;

    // software trigger, stamped in the base of its own clock
    sw_trigger = active && chance(trig_pct);
    if (sw_trigger) begin
      trigger_judge.push_back(trigger_record(clock_time, stamp_next));
      trigger_judge_clock.push_back(clock_index + 2);
    end

    // Sequencer records trail the clock by seq_lag clocks and fall on phases
    // 1 to 7, which the software trigger never uses.
    seq_rec = '0;
    if (clock_time >= time_base + 8 * longint'(seq_lag)) begin
      pd_itime_t seq_time;
      seq_time  = clock_time - 8 * longint'(seq_lag);
      seq_bound = seq_time + 8;
      if (active && chance(seq_pct)) begin
        pd_itime_t itime;
        itime = seq_time + pd_itime_t'(1 + $urandom % 7);
        if (itime < seq_last) itime = seq_last;
        seq_last = itime;
        seq_rec  = seq_record(itime, (itime + offset_now) & TsMask);
        // the bound covers the record it is sent with
        seq_bound = itime;
        if (capture) offer(seq_rec);
      end
    end

    // a statistics record is held until it is taken
    if (stats_taken) begin
      stats_rec   = '0;
      stats_taken = 1'b0;
    end
    if (clock_time >= time_base + 8 * longint'(stats_lag)) begin
      pd_itime_t stats_time;
      stats_time = clock_time - 8 * longint'(stats_lag);
      if (!stats_rec.valid && active && chance(stats_pct)) begin
        stats_rec = stats_record(stats_time + pd_itime_t'($urandom % 8));
      end
      stats_bound = stats_rec.valid ? stats_rec.itime : stats_time;
    end

    for (int subch = 0; subch < NumSubch; subch++) begin
      pd_lane_t arrivals[$];
      int unsigned count;
      int unsigned release_count;
      pd_itime_t released_now;

      // arrivals of this tap clock
      if (active && subch < int'(active_subch)) begin
        for (int phase = 0; phase < PhasesPerClock; phase++) begin
          if (lanes_per_clock != 0) begin
            if (phase < int'(lanes_per_clock)) begin
              arrivals.push_back(random_lane(clock_time + pd_itime_t'(phase)));
            end
          end else if (chance(density)) begin
            arrivals.push_back(random_lane(clock_time + pd_itime_t'(phase)));
          end
        end
      end

      // the last arrivals that find the skid buffer full are dropped
      drops[subch] = '0;
      count        = 0;
      foreach (arrivals[index]) begin
        if (skid[subch].size() < SkidDepth) begin
          skid[subch].push_back(arrivals[index]);
        end else begin
          if (count == 0) begin
            drops[subch].first_itime = arrivals[index].itime;
            drops[subch].first_ts    = arrivals[index].ts;
          end
          drops[subch].last_itime = arrivals[index].itime;
          drops[subch].last_ts    = arrivals[index].ts;
          count++;
          if (capture) begin
            pd_rec_t gone;
            gone       = '0;
            gone.itime = arrivals[index].itime;
            gone.ts    = arrivals[index].ts;
            skid_lost[subch].push_back(gone);
          end
        end
      end
      if (count != 0) begin
        drops[subch].valid = 1'b1;
        drops[subch].count = 4'(count);
        skid_dropped_total += count;
      end

      // release up to five, oldest first
      release_count = chance(release_pct) ? NumLanes : $urandom % (NumLanes + 1);
      if (lanes_per_clock != 0) release_count = NumLanes;
      lanes[subch] = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lane < int'(release_count) && skid[subch].size() != 0) begin
          lanes[subch][lane] = skid[subch].pop_front();
          if (capture) begin
            offer(raw_record(lanes[subch][lane], subch));
            offered_clock[lanes[subch][lane].itime*8+subch] = clock_index;
          end
          if (active && chance(viol_pct)) begin
            viol_due[subch].push_back(random_violation(
                                      subch, lanes[subch][lane].itime, lanes[subch][lane].ts));
            viol_due_clock[subch].push_back(clock_index + ViolDelay);
          end
        end
      end
      released_now    = (skid[subch].size() != 0) ? skid[subch][0].itime : clock_time + 8;
      released[subch] = released_now;
      // a lagging release stands in for the checker's delay ahead of the trace FIFO
      if (release_lag != 0) begin
        released[subch] = (released_history[subch].size() >= release_lag)
            ? released_history[subch][released_history[subch].size()-release_lag] : time_base;
      end

      // A time-driven event sits at the end of the released span, so it
      // follows every lane event of the clock and precedes later ones.
      if (active && released_history[subch].size() != 0
          && released_now > released_history[subch][$] && chance(
              viol_pct / 4
          )) begin
        viol_due[subch].push_back(
            random_violation(subch, released_now - 1, (released_now - 1 + offset_now) & TsMask));
        viol_due_clock[subch].push_back(clock_index + ViolDelay);
      end
      released_history[subch].push_back(released_now);

      // checker output, ViolDelay clocks behind the lanes
      viol[subch] = '0;
      begin
        int unsigned slot;
        slot = 0;
        while (viol_due[subch].size() != 0 && viol_due_clock[subch][0] <= clock_index && slot < Events) begin
          viol[subch][slot] = viol_due[subch].pop_front();
          void'(viol_due_clock[subch].pop_front());
          if (capture) offer(violation_record(viol[subch][slot]));
          slot++;
        end
      end
      // a watermark may trail further than it must, which leaves it below
      // violations already delivered
      viol_wm[subch] = (released_history[subch].size() > ViolDelay + wm_lag)
          ? released_history[subch][released_history[subch].size()-1-ViolDelay-wm_lag] : time_base;
      if (viol_due[subch].size() != 0 && viol_due[subch][0].second_itime < viol_wm[subch]) begin
        viol_wm[subch] = viol_due[subch][0].second_itime;
      end
      while (released_history[subch].size() > ViolDelay + wm_lag + release_lag + 2) begin
        void'(released_history[subch].pop_front());
      end
    end
  endtask

  // a long idle stretch moves time far ahead while nothing is held
  function automatic logic idle_everywhere();
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (skid[subch].size() != 0 || viol_due[subch].size() != 0) return 1'b0;
    end
    return !load_pending && !load_judged && trigger_judge.size() == 0 && !stats_rec.valid;
  endfunction

  task automatic run(int unsigned clocks, logic active);
    repeat (clocks) begin
      @(negedge clk);
      clock_index++;
      if (active && chance(jump_pct) && idle_everywhere()) begin
        time_base += 64'd1 << (20 + $urandom % 24);
      end
      drive_clock(active);
    end
  endtask

  // inputs as the units upstream hold them in reset
  function automatic void quiet_inputs();
    capture    = 1'b1;
    lanes      = '0;
    drops      = '0;
    released   = '0;
    viol       = '0;
    viol_wm    = '0;
    tl_rec     = '0;
    now        = '0;
    stamp_ts   = '0;
    sw_trigger  = 1'b0;
    seq_rec     = '0;
    seq_bound   = '0;
    seq_last    = '0;
    stats_rec   = '0;
    stats_bound = '0;
    stats_taken = 1'b0;
    out_ready   = 1'b0;
  endfunction

  function automatic void clear_reference();
    pending.delete();
    pending_count = 0;
    offered_clock.delete();
    for (int source = 0; source < NumSources; source++) begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        lost[source][subch].delete();
        gaps[source][subch].delete();
      end
    end
    for (int subch = 0; subch < NumSubch; subch++) begin
      skid[subch].delete();
      skid_lost[subch].delete();
      viol_due[subch].delete();
      viol_due_clock[subch].delete();
      released_history[subch].delete();
      trace_drop_total[subch] = 0;
    end
    side_drop_total = 0;
    gap_events      = 0;
    gap_total       = 0;
    load_pending    = 1'b0;
    load_judged     = 1'b0;
    trigger_judge.delete();
    trigger_judge_clock.delete();
    last_key        = '0;
  endfunction

  // drain with the packer ready and time moving, then settle the rest
  task automatic drain_and_check();
    longint unsigned lost_records[NumSources];
    int unsigned quiet;
    quiet = 0;
    while (quiet < 64 + wm_lag) begin
      longint unsigned out_before;
      out_before = out_total;
      run(1, 1'b0);
      quiet = (out_total == out_before && !out_valid) ? quiet + 1 : 0;
      if (clock_index > run_clocks + 200000) begin
        fail("drain did not finish");
        break;
      end
    end
    settle_below('1, '1);
    if (pending_count != 0) fail($sformatf("%0d records neither out nor lost", pending_count));

    for (int source = 0; source < NumSources; source++) begin
      lost_records[source] = 0;
      for (int subch = 0; subch < NumSubch; subch++) begin
        lost_records[source] += lost[source][subch].size();
      end
    end
    for (int subch = 0; subch < NumSubch; subch++) begin
      check_cover($sformatf("skid subchannel %0d", subch), skid_lost[subch], gaps[0][subch]);
      check_cover($sformatf("trace subchannel %0d", subch), lost[1][subch], gaps[1][subch]);
      check_cover($sformatf("violation subchannel %0d", subch), lost[2][subch], gaps[2][subch]);
      if (trace_drop_total[subch] != lost[1][subch].size()) begin
        fail($sformatf(
             "subchannel %0d: %0d trace drops counted, %0d lost",
             subch,
             trace_drop_total[subch],
             lost[1][subch].size()
             ));
      end
    end
    begin
      pd_rec_t triggers[$];
      pd_rec_t seq_triggers[$];
      pd_rec_t loads[$];
      pd_rec_t trigger_gaps[$];
      pd_rec_t seq_gaps[$];
      pd_rec_t load_gaps[$];
      // a gap of source 3 covers a run of its own queue; the first record tells which
      pd_rec_t side_lost[$];
      pd_rec_t side_gaps[$];
      side_lost = lost[3][0];
      side_gaps = gaps[3][0];
      foreach (side_lost[index]) begin
        if (side_lost[index].cls != CLS_TRIGGER) loads.push_back(side_lost[index]);
        else if (side_lost[index].data[15:8] == 8'd1) seq_triggers.push_back(side_lost[index]);
        else triggers.push_back(side_lost[index]);
      end
      // A software trigger and a load of the same clock have the same time and
      // timestamp, so their gaps are told apart by the run that each would
      // cover next in its own queue. Two gaps that fit both are alike.
      begin
        int unsigned next_trigger;
        int unsigned next_load;
        next_trigger = 0;
        next_load    = 0;
        foreach (side_gaps[index]) begin
          logic        is_seq;
          logic        fits_trigger;
          logic        fits_load;
          logic        starts_trigger;
          int unsigned count;
          is_seq         = 1'b0;
          starts_trigger = 1'b0;
          count          = side_gaps[index].data[31:16];
          foreach (seq_triggers[other]) begin
            if (seq_triggers[other].itime == side_gaps[index].itime
                && seq_triggers[other].ts[47:0] == side_gaps[index].data[79:32])
              is_seq = 1'b1;
          end
          foreach (triggers[other]) begin
            if (triggers[other].itime == side_gaps[index].itime
                && triggers[other].ts[47:0] == side_gaps[index].data[79:32])
              starts_trigger = 1'b1;
          end
          fits_trigger = count != 0 && next_trigger + count <= triggers.size()
              && triggers[next_trigger].itime == side_gaps[index].itime
              && triggers[next_trigger].ts[47:0] == side_gaps[index].data[79:32]
              && triggers[next_trigger+count-1].ts[47:0] == side_gaps[index].data[127:80];
          fits_load = count != 0 && next_load + count <= loads.size()
              && loads[next_load].itime == side_gaps[index].itime
              && loads[next_load].ts[47:0] == side_gaps[index].data[79:32]
              && loads[next_load+count-1].ts[47:0] == side_gaps[index].data[127:80];
          if (is_seq) begin
            seq_gaps.push_back(side_gaps[index]);
          end else if (fits_trigger || (!fits_load && starts_trigger)) begin
            trigger_gaps.push_back(side_gaps[index]);
            next_trigger += count;
          end else begin
            load_gaps.push_back(side_gaps[index]);
            next_load += count;
          end
        end
      end
      check_cover("trigger queue", triggers, trigger_gaps);
      check_cover("sequencer queue", seq_triggers, seq_gaps);
      check_cover("time-load queue", loads, load_gaps);
      // statistics records wait at the source and are never lost
      if (lost[4][0].size() != 0) begin
        fail($sformatf("%0d statistics records lost, first at itime %0d", lost[4][0].size(),
                       lost[4][0][0].itime));
      end
    end
    if (side_drop_total != lost_records[2] + lost_records[3]) begin
      fail($sformatf(
           "%0d side drops counted, %0d lost", side_drop_total, lost_records[2] + lost_records[3]));
    end
    // the event is one bit, so gaps queued in one clock show once
    if (gap_events > gap_total || (gap_total != 0) != (gap_events != 0)) begin
      fail($sformatf("%0d clocks with a gap event, %0d gap records", gap_events, gap_total));
    end
    if (expect_no_loss != 0 && (lost_records[1] + lost_records[2] + lost_records[3] != 0)) begin
      fail($sformatf(
           "records lost where none may be: trace %0d, violation %0d, trigger and load %0d",
           lost_records[1],
           lost_records[2],
           lost_records[3]
           ));
    end
    $display(
        "tb_merger: lost at the trace FIFO %0d, violation queues %0d, trigger and load queues %0d, skid %0d",
        lost_records[1], lost_records[2], lost_records[3], skid_dropped_total);
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("clocks=%d", run_clocks)) run_clocks = 20000;
    if (!$value$plusargs("density=%d", density)) density = 50;
    if (!$value$plusargs("release=%d", release_pct)) release_pct = 80;
    if (!$value$plusargs("viol=%d", viol_pct)) viol_pct = 5;
    if (!$value$plusargs("trig=%d", trig_pct)) trig_pct = 1;
    if (!$value$plusargs("seq=%d", seq_pct)) seq_pct = 0;
    if (!$value$plusargs("seq_lag=%d", seq_lag)) seq_lag = 0;
    if (!$value$plusargs("stats=%d", stats_pct)) stats_pct = 0;
    if (!$value$plusargs("stats_lag=%d", stats_lag)) stats_lag = 0;
    if (!$value$plusargs("load=%d", load_pct)) load_pct = 1;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 90;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("stall_clocks=%d", stall_clocks)) stall_clocks = 40;
    if (!$value$plusargs("stall_at=%d", stall_at)) stall_at = 0;
    if (!$value$plusargs("lanes=%d", lanes_per_clock)) lanes_per_clock = 0;
    if (!$value$plusargs("active=%d", active_subch)) active_subch = NumSubch;
    if (!$value$plusargs("jump=%d", jump_pct)) jump_pct = 0;
    if (!$value$plusargs("wm_lag=%d", wm_lag)) wm_lag = 0;
    if (!$value$plusargs("release_lag=%d", release_lag)) release_lag = 0;
    if (!$value$plusargs("capture_off=%d", capture_off_pct)) capture_off_pct = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("no_loss=%d", expect_no_loss)) expect_no_loss = 0;
    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 0;
    if (!$value$plusargs("max_latency=%d", max_latency)) max_latency = 0;
    if (!$value$plusargs("time_base=%d", time_base)) time_base = 0;

    errors             = 0;
    base_jumps         = 0;
    base_steps         = 0;
    clock_index        = 0;
    out_total          = 0;
    offered_total      = 0;
    skid_dropped_total = 0;
    latency_sum        = 0;
    latency_count      = 0;
    latency_min        = '1;
    latency_max        = 0;
    out_window_records = 0;
    out_window_clocks  = 0;
    measuring          = 1'b0;
    stall_left         = 0;
    offset_now         = '0;
    stamp_next         = '0;
    foreach (out_class[index]) out_class[index] = 0;
    clear_reference();

    rst_n = 1'b0;
    quiet_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("tb_merger: %0d subchannels, mode %s, %0d clocks", NumSubch, mode, run_clocks);
    if (reset_at != 0) begin
      // traffic, a reset in the middle of it, and traffic from the first clock after
      run(reset_at, 1'b1);
      @(negedge clk);
      rst_n = 1'b0;
      quiet_inputs();
      clear_reference();
      offset_now = '0;
      stamp_next = '0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      run(run_clocks - reset_at, 1'b1);
    end else begin
      measuring = 1'b1;
      run(run_clocks, 1'b1);
      measuring = 1'b0;
    end
    drain_and_check();

    $display(
        "tb_merger: %0d records out (%0d commands, %0d violations, %0d triggers, %0d time loads, %0d statistics, %0d gaps)",
        out_total, out_class[CLS_COMMAND], out_class[CLS_VIOLATION], out_class[CLS_TRIGGER],
        out_class[CLS_TIME_LOAD], out_class[CLS_STATS], out_class[CLS_GAP]);
    if (out_window_clocks != 0) begin
      $display("tb_merger: %0d records in %0d clocks while driven, %0d.%02d per clock",
               out_window_records, out_window_clocks, out_window_records / out_window_clocks,
               (out_window_records * 100 / out_window_clocks) % 100);
      // the rate target is given in hundredths of a record per clock
      if (out_window_records * 100 < longint'(min_rate) * out_window_clocks) begin
        fail($sformatf(
             "%0d records per 100 clocks, below the %0d required",
             out_window_records * 100 / out_window_clocks,
             min_rate
             ));
      end
    end
    if (max_latency != 0 && latency_max > max_latency) begin
      fail($sformatf("command latency reached %0d clocks, above %0d", latency_max, max_latency));
    end
    $display("tb_merger: merge base stepped %0d times and jumped %0d times", base_steps,
             base_jumps);
    if (latency_count != 0) begin
      $display("tb_merger: command latency from the lanes %0d to %0d clocks, mean %0d.%02d",
               latency_min, latency_max, latency_sum / latency_count,
               (latency_sum * 100 / latency_count) % 100);
    end
    if (errors != 0) begin
      $error("tb_merger: FAIL, %0d errors", errors);
    end else begin
      $display("tb_merger: PASS");
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    #(64'd2 * HalfPeriod * 64'd2000000);
    $error("tb_merger: watchdog, no end after 2000000 clocks");
    $finish;
  end

endmodule
