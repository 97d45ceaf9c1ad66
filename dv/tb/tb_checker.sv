module tb_checker #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
);

  import pd_pkg::*;
  import pd_host_sched_pkg::*;
  import pd_checker_model_pkg::*;

  localparam int NumSubch = Cfg.NumSubch;
  localparam int SkidDepth = 32;
  localparam int TimeLanes = NumLanes;
  localparam longint TsMask = Cfg.TsWidth >= 64 ? -64'sd1 : (64'sd1 <<< Cfg.TsWidth) - 1;
  localparam int HistoryDepth = 64;

  // clock and reset
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk = ~clk;

  // checker ports
  logic                                 enable;
  pd_timing_t                           timing;
  logic        [63:0]                   rule_enable;
  logic        [63:0]                   margin_mask;
  pd_lanes_t   [NumSubch-1:0]           lanes;
  pd_drop_t    [NumSubch-1:0]           drop;
  pd_itime_t   [NumSubch-1:0]           released;
  logic                                 load_seen;
  pd_itime_t                            load_itime;
  pd_ts_t                               stamp_ts;
  pd_lanes_t   [NumSubch-1:0]           lanes_out;
  pd_drop_t    [NumSubch-1:0]           drop_out;
  pd_itime_t   [NumSubch-1:0]           released_out;
  pd_viol_t    [NumSubch-1:0][NumLanes:0] viol;
  pd_itime_t   [NumSubch-1:0]           viol_wm;
  logic        [NumRules-1:0][7:0]      viol_inc;
  logic        [15:0]                   skipped_inc;
  pd_margin_t  [NumRules-1:0]           min_margin;
  logic        [NumRules-1:0]           min_clear;
  pd_margin_t                           margin_sample;

  pd_checker #(
    .Cfg(Cfg)
  ) u_checker (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .enable_i       (enable),
    .timing_i       (timing),
    .rule_enable_i  (rule_enable),
    .margin_mask_i  (margin_mask),
    .lanes_i        (lanes),
    .drop_i         (drop),
    .released_i     (released),
    .load_seen_i    (load_seen),
    .load_itime_i   (load_itime),
    .stamp_ts_i     (stamp_ts),
    .lanes_o        (lanes_out),
    .drop_o         (drop_out),
    .released_o     (released_out),
    .viol_o         (viol),
    .viol_wm_o      (viol_wm),
    .viol_inc_o     (viol_inc),
    .skipped_inc_o  (skipped_inc),
    .min_margin_o   (min_margin),
    .min_clear_i    (min_clear),
    .margin_sample_o(margin_sample)
  );

  // expected events
  typedef struct {
    pd_viol_t viol;
    int       lane;
    longint   due;
  } expect_t;

  typedef struct {
    pd_margin_t sample;
    longint     cycle;
    int         ties;
    longint     tie_ts[16];
  } sample_t;

  typedef struct {
    pd_lanes_t [NumSubch-1:0] lanes;
    pd_drop_t  [NumSubch-1:0] drop;
    pd_itime_t [NumSubch-1:0] released;
    bit        [NumSubch-1:0][NumLanes-1:0] annotate;
    logic      [NumSubch-1:0][NumLanes-1:0] row_known;
    pd_row_t   [NumSubch-1:0][NumLanes-1:0] row;
  } input_t;

  typedef struct {
    pd_slot_t slot;
    longint   tap_clock;
    longint   itime;
    longint   ts;
  } skid_entry_t;

  typedef struct {
    longint   ck;
    int       subch;
    pd_slot_t slot;
  } script_entry_t;

  typedef struct {
    longint ck;
    int     subch;
    int     rule;
    int     group;
    int     bank;
    longint measured;
    longint programmed;
    int     rank;
    longint first;
  } script_expect_t;

  typedef struct {
    longint tap;
    int     register_index;
    int     value;
  } script_write_t;

  expect_t        expected_lane[NumSubch][$];
  expect_t        expected_time[NumSubch][$];
  sample_t        expected_sample[$];
  int             count_history[HistoryDepth][NumRules];
  int             skipped_history[HistoryDepth];
  string          skipped_detail[HistoryDepth];
  input_t         input_history[HistoryDepth];
  skid_entry_t    skid[NumSubch][$];
  script_entry_t  script[$];
  longint         drop_first[NumSubch][MaxRanks];
  longint         drop_last[NumSubch][MaxRanks];
  script_expect_t script_expected[$];
  script_write_t  script_writes[$];
  int             script_caps[longint];
  pd_viol_t       model_events[$];

  // testbench state
  int        model;
  pd_host_sched sched;
  string     test_name;
  int unsigned seed;
  longint    cycle;
  longint    tap_clock;
  longint    offset;
  longint    sched_itime_base;
  bit        use_sched;
  bit        bench_started = 1'b0;
  bit        in_reset;
  bit        release_reset;
  logic [NumRules-1:0] clear_request;
  bit        enable_now;
  bit        load_request;
  longint    load_value;
  bit        load_held;
  longint    load_at;
  longint    stamp_at;
  int        release_cap;
  int        errors;
  int        error_prints;
  int        max_prints;
  longint    max_cycles;

  // measurements
  longint    dut_events;
  longint    model_event_total;
  longint    lane_latency;
  longint    time_latency;
  longint    sample_latency;
  int        output_delay;
  longint    dut_viol_total[NumRules];
  longint    dut_skipped_total;
  longint    ref_viol_total[NumRules];
  longint    ref_skipped_total;
  pd_itime_t wm_prev[NumSubch];
  bit        wm_valid;
  longint    same_bank_clocks;
  longint    drop_count;
  longint    refresh_lag;
  longint    lanes_used[NumLanes+1];
  int        count_latency;
  bit        show_refresh;
  longint    first_count_cycle;

  // the checker's events, kept for tests that read them back
  bit        keep_events;
  pd_viol_t  dut_log[$];

  // watched command of a directed operation
  bit        watching;
  int        watch_rule;
  int        watch_state;
  int        watch_margin;

  // skipped checks of one scripted command
  longint    skip_watch_itime;
  longint    skip_watch_mask;
  longint    skip_watch_before;

  // tap clocks that carry a load, and how late watched commands and a rise leave
  bit        load_clocks[longint];
  longint    lag_watch[longint];
  longint    rise_watch;
  longint    rise_lag;

  function automatic void fail(string text);
    errors++;
    if (error_prints < max_prints) begin
      error_prints++;
      $display("[%0d] mismatch: %s", cycle, text);
    end
  endfunction

  function automatic string viol_text(pd_viol_t v);
    return $sformatf({"rule %0d others %h sub %0d rank %0d bg %0d bank %0d cmds %0d/%0d ",
                      "itime %0d/%0d ts %0h/%0h straddle %0d measured %0d programmed %0d"},
                     v.rule, v.others, v.subch, v.rank, v.bg, v.bank, v.first_cmd, v.second_cmd,
                     v.first_itime, v.second_itime, v.first_ts, v.second_ts, v.straddle,
                     v.measured, v.programmed);
  endfunction

  function automatic string margin_text(pd_margin_t m);
    return $sformatf("margin %0d rule %0d sub %0d rank %0d bg %0d bank %0d ts %0h", m.margin,
                     m.rule, m.subch, m.rank, m.bg, m.bank, m.ts);
  endfunction

  // configuration of the checker and the model together
  task automatic set_timing_all(pd_timing_t values);
    timing = values;
    for (int i = 0; i < NumTimingRegs; i++) pdtm_set_timing(model, i, int'(values[i]));
  endtask

  task automatic set_rule_enable(logic [63:0] mask);
    rule_enable = mask;
    pdtm_set_rule_enable(model, longint'(mask));
  endtask

  task automatic set_margin_mask(logic [63:0] mask);
    margin_mask = mask;
    pdtm_set_margin_mask(model, longint'(mask));
  endtask

  // slots of one tap clock
  function automatic void tap_slots(output pd_slot_t slots[MaxSubch][PhasesPerClock]);
    pd_slot_t from_sched[MaxSubch][PhasesPerClock];
    foreach (slots[s, p]) slots[s][p] = '0;
    if (use_sched) begin
      sched_itime_base = sched.clock_index * PhasesPerClock - tap_clock * PhasesPerClock;
      sched.next_clock(from_sched);
      slots = from_sched;
    end
    while (script.size() > 0 && script[0].ck < (tap_clock + 1) * PhasesPerClock) begin
      script_entry_t entry;
      entry = script.pop_front();
      if (entry.ck >= tap_clock * PhasesPerClock) begin
        slots[entry.subch][int'(entry.ck % PhasesPerClock)] = entry.slot;
      end else begin
        fail($sformatf("script entry at CK %0d came too late", entry.ck));
      end
    end
  endfunction

  // ingress: stamps, skid buffers released in step, drops and released times
  task automatic ingress(input pd_slot_t slots[MaxSubch][PhasesPerClock],
                         output pd_lanes_t [NumSubch-1:0] lanes_next,
                         output pd_drop_t [NumSubch-1:0] drop_next,
                         output pd_itime_t [NumSubch-1:0] released_next);
    int count[NumSubch];
    bit changed;
    lanes_next = '0;
    drop_next = '0;
    released_next = '0;
    for (int s = 0; s < NumSubch; s++) begin
      for (int p = 0; p < PhasesPerClock; p++) begin
        skid_entry_t entry;
        if (!slots[s][p].valid) continue;
        entry.slot = slots[s][p];
        entry.tap_clock = tap_clock;
        entry.itime = tap_clock * PhasesPerClock + p;
        entry.ts = (entry.itime + offset) & TsMask;
        if (skid[s].size() < SkidDepth) begin
          skid[s].push_back(entry);
        end else begin
          if (!drop_next[s].valid) begin
            drop_next[s].valid = 1'b1;
            drop_next[s].first_itime = pd_itime_t'(entry.itime);
            drop_next[s].first_ts = pd_ts_t'(entry.ts);
          end
          drop_next[s].count++;
          if (!drop_next[s].ranks[entry.slot.rank]) begin
            drop_first[s][entry.slot.rank] = entry.itime;
            drop_next[s].first_phase[entry.slot.rank] = pd_phase_t'(p);
          end
          drop_last[s][entry.slot.rank] = entry.itime;
          drop_next[s].ranks[entry.slot.rank] = 1'b1;
          drop_next[s].last_itime = pd_itime_t'(entry.itime);
          drop_next[s].last_ts = pd_ts_t'(entry.ts);
          drop_count++;
        end
      end
      count[s] = skid[s].size();
      if (count[s] > NumLanes) count[s] = NumLanes;
      if (count[s] > release_cap) count[s] = release_cap;
    end

    // no record overtakes an earlier tap clock of another subchannel
    do begin
      longint oldest = 64'h7fffffffffffffff;
      changed = 0;
      for (int s = 0; s < NumSubch; s++) begin
        if (count[s] < skid[s].size() && skid[s][count[s]].tap_clock < oldest) begin
          oldest = skid[s][count[s]].tap_clock;
        end
      end
      for (int s = 0; s < NumSubch; s++) begin
        while (count[s] > 0 && skid[s][count[s]-1].tap_clock > oldest) begin
          count[s]--;
          changed = 1;
        end
      end
    end while (changed);

    for (int s = 0; s < NumSubch; s++) begin
      for (int i = 0; i < count[s]; i++) begin
        skid_entry_t entry = skid[s].pop_front();
        if (s == 0 && lag_watch.exists(entry.itime)) lag_watch[entry.itime] = tap_clock - entry.tap_clock;
        if (entry.slot.cmd == CMD_REFAB && tap_clock - entry.tap_clock > refresh_lag) begin
          refresh_lag = tap_clock - entry.tap_clock;
        end
        lanes_next[s][i].valid = 1'b1;
        lanes_next[s][i].cmd   = entry.slot.cmd;
        lanes_next[s][i].ap    = entry.slot.ap;
        lanes_next[s][i].rank  = entry.slot.rank;
        lanes_next[s][i].bg    = entry.slot.bg;
        lanes_next[s][i].bank  = entry.slot.bank;
        lanes_next[s][i].addr  = entry.slot.addr;
        lanes_next[s][i].itime = pd_itime_t'(entry.itime);
        lanes_next[s][i].ts    = pd_ts_t'(entry.ts);
      end
      lanes_used[count[s]]++;
      released_next[s] = skid[s].size() > 0 ? pd_itime_t'(skid[s][0].itime)
                                            : pd_itime_t'((tap_clock + 1) * PhasesPerClock);
    end
    if (rise_watch >= 0 && rise_lag < 0 && longint'(released_next[0]) > rise_watch) begin
      rise_lag = tap_clock - rise_watch / PhasesPerClock;
    end
  endtask

  // the model sees what the checker sees
  task automatic model_clock(input pd_lanes_t [NumSubch-1:0] lanes_next,
                             input pd_drop_t [NumSubch-1:0] drop_next,
                             input pd_itime_t [NumSubch-1:0] released_next,
                             ref input_t record);
    int count;
    int margin, rule, subch, rank, group, bank, ties;
    longint ts;
    pdtm_clock_begin(model);
    skipped_detail[cycle % HistoryDepth] = "";
    if (load_request) pdtm_load(model, load_at, load_value & TsMask);
    for (int s = 0; s < NumSubch; s++) begin
      // each rank's drop sits at its own first dropped command, which drop_i does not carry
      for (int r = 0; r < Cfg.NumRanks; r++) begin
        if (drop_next[s].valid && drop_next[s].ranks[r]) begin
          pdtm_drop(model, s, 1 << r, drop_first[s][r], drop_last[s][r]);
        end
      end
    end
    for (int s = 0; s < NumSubch; s++) begin
      bit [MaxRanks*MaxBankGroups*MaxBanks-1:0] banks_hit;
      bit same_bank;
      banks_hit = '0;
      same_bank = 0;
      for (int i = 0; i < NumLanes; i++) begin
        int row_known, row;
        pd_lane_t lane = lanes_next[s][i];
        if (!lane.valid) continue;
        void'(pdtm_command(model, s, i, int'(lane.cmd), int'(lane.ap), int'(lane.rank),
                           int'(lane.bg), int'(lane.bank), int'(lane.addr), longint'(lane.itime),
                           longint'(lane.ts), row_known, row));
        skipped_detail[cycle % HistoryDepth] = {skipped_detail[cycle % HistoryDepth],
            $sformatf(" %0d:%s@%0d skips %h", s, lane.cmd.name(), lane.itime,
                      pdtm_last_skips(model))};
        if (show_refresh && lane.cmd inside {CMD_REFAB, CMD_REFSB}) begin
          longint debt;
          int known = pdtm_debt(model, s, int'(lane.rank), debt);
          $display("[%0d] sub %0d rank %0d %s bank %0d at %0d: debt %0d (known %0d)", cycle, s,
                   lane.rank, lane.cmd.name(), lane.bank, lane.itime, debt, known);
        end
        record.annotate[s][i] = enable_now && lane.cmd inside {CMD_RD, CMD_WR};
        record.row_known[s][i] = row_known[0];
        record.row[s][i] = pd_row_t'(row);
        if (s == 0 && longint'(lane.itime) == skip_watch_itime) begin
          skip_watch_mask = pdtm_last_skips(model);
          skip_watch_before = i > 0 ? longint'(lanes_next[s][i-1].itime) : -1;
        end
        if (watching && sched.final_time >= 0 && s == sched.directed_subch &&
            longint'(lane.itime) == sched.final_time - sched_itime_base) begin
          watch_state = pdtm_last_check(model, watch_rule, watch_margin);
        end
        if (lane.cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PREPB}) begin
          int key = (int'(lane.rank) * MaxBankGroups + int'(lane.bg)) * MaxBanks + int'(lane.bank);
          if (banks_hit[key]) same_bank = 1;
          banks_hit[key] = 1'b1;
        end
      end
      if (same_bank) same_bank_clocks++;
    end
    for (int s = 0; s < NumSubch; s++) pdtm_released(model, s, longint'(released_next[s]));
    pdtm_clock_end(model);

    // events
    count = pdtm_event_count(model);
    for (int i = 0; i < count; i++) begin
      expect_t e;
      int m_subch, m_lane, m_rule, m_rank, m_group, m_bank, m_first, m_second;
      int m_straddle, m_measured, m_programmed;
      longint m_others, m_fi, m_si, m_fts, m_sts;
      pdtm_event(model, i, m_subch, m_lane, m_rule, m_others, m_rank, m_group, m_bank, m_first,
                 m_second, m_fi, m_si, m_fts, m_sts, m_straddle, m_measured, m_programmed);
      e.viol = '0;
      e.viol.valid = 1'b1;
      e.viol.rule = pd_rule_e'(m_rule);
      e.viol.others = pd_rule_mask_t'(m_others);
      e.viol.subch = pd_subch_t'(m_subch);
      e.viol.rank = pd_rank_t'(m_rank);
      e.viol.bg = pd_bg_t'(m_group);
      e.viol.bank = pd_bank_t'(m_bank);
      e.viol.first_cmd = pd_cmd_e'(m_first);
      e.viol.second_cmd = pd_cmd_e'(m_second);
      e.viol.first_itime = pd_itime_t'(m_fi);
      e.viol.second_itime = pd_itime_t'(m_si);
      e.viol.first_ts = pd_ts_t'(m_fts);
      e.viol.second_ts = pd_ts_t'(m_sts);
      e.viol.straddle = m_straddle[0];
      e.viol.measured = m_measured[SpacingWidth-1:0];
      e.viol.programmed = m_programmed[SpacingWidth-1:0];
      e.lane = m_lane;
      e.due = cycle + 3;
      model_events.push_back(e.viol);
      model_event_total++;
      if (m_lane == TimeLanes) expected_time[m_subch].push_back(e);
      else expected_lane[m_subch].push_back(e);
    end

    // counts
    for (int r = 0; r < NumRules; r++) begin
      count_history[cycle % HistoryDepth][r] = pdtm_viol_inc(model, r);
    end
    skipped_history[cycle % HistoryDepth] = pdtm_skipped_inc(model);
    if (first_count_cycle < 0) begin
      int any = skipped_history[cycle % HistoryDepth];
      for (int r = 0; r < NumRules; r++) any += count_history[cycle % HistoryDepth][r];
      if (any != 0) first_count_cycle = cycle;
    end

    // margin sample
    if (pdtm_margin_sample(model, margin, rule, subch, rank, group, bank, ts, ties)) begin
      sample_t sample;
      sample.sample = '0;
      sample.sample.valid = 1'b1;
      sample.sample.margin = margin[SpacingWidth:0];
      sample.sample.rule = pd_rule_e'(rule);
      sample.sample.subch = pd_subch_t'(subch);
      sample.sample.rank = pd_rank_t'(rank);
      sample.sample.bg = pd_bg_t'(group);
      sample.sample.bank = pd_bank_t'(bank);
      sample.sample.ts = pd_ts_t'(ts);
      sample.cycle = cycle;
      sample.ties = 0;
      for (int i = 0; i < ties && i < 16; i++) begin
        longint tie;
        if (pdtm_margin_sample_tie(model, i, tie)) sample.tie_ts[sample.ties++] = tie;
      end
      expected_sample.push_back(sample);
    end
  endtask

  // comparison of the checker's outputs with the model
  function automatic bit viol_equal(pd_viol_t a, pd_viol_t b);
    return a.valid == b.valid && a.rule == b.rule && a.others == b.others && a.subch == b.subch &&
        a.rank == b.rank && a.bg == b.bg && a.bank == b.bank && a.first_cmd == b.first_cmd &&
        a.second_cmd == b.second_cmd && a.first_itime == b.first_itime &&
        a.second_itime == b.second_itime && a.first_ts == b.first_ts &&
        a.second_ts == b.second_ts && a.straddle == b.straddle && a.measured == b.measured &&
        a.programmed == b.programmed;
  endfunction

  task automatic check_events();
    for (int s = 0; s < NumSubch; s++) begin
      // Every event of the clock, in index order, which must be time order. A
      // command's event is due in its clock, a time-driven report comes in
      // order within a fixed latency.
      bit seen_any = 0;
      pd_itime_t seen_itime = '0;
      for (int i = 0; i <= NumLanes; i++) begin
        pd_viol_t got = viol[s][i];
        if (got.valid !== 1'b0 && got.valid !== 1'b1) fail($sformatf("viol_o[%0d][%0d] valid is X", s, i));
        if (got.valid !== 1'b1) continue;
        dut_events++;
        if (keep_events) dut_log.push_back(got);
        if (longint'(got.second_itime) < longint'(wm_prev[s]) && wm_valid) begin
          fail($sformatf("event at itime %0d below the earlier watermark %0d", got.second_itime,
                         wm_prev[s]));
        end
        if (seen_any && got.second_itime < seen_itime) begin
          fail($sformatf("sub %0d: event %0d at itime %0d follows one at itime %0d", s, i,
                         got.second_itime, seen_itime));
        end
        seen_any   = 1;
        seen_itime = got.second_itime;
        if (got.rule == R_REF_POSTPONE && got.second_cmd == CMD_NONE) begin
          if (expected_time[s].size() == 0) begin
            fail($sformatf("sub %0d: unexpected time-driven report %s", s, viol_text(got)));
          end else begin
            expect_t e = expected_time[s].pop_front();
            if (!viol_equal(got, e.viol)) begin
              fail($sformatf("sub %0d time-driven:\n   got      %s\n   expected %s", s,
                             viol_text(got), viol_text(e.viol)));
            end
            if (time_latency < 0) begin
              time_latency = cycle - e.due + 3;
              $display("time-driven report seen %0d clocks after the clock whose released passed it",
                       time_latency);
            end else if (cycle - e.due + 3 != time_latency) begin
              fail($sformatf("time-driven report latency %0d, earlier %0d", cycle - e.due + 3,
                             time_latency));
            end
          end
        end else begin
          int found = -1;
          for (int k = 0; k < expected_lane[s].size() && expected_lane[s][k].due <= cycle; k++) begin
            if (found < 0 && expected_lane[s][k].due == cycle && viol_equal(got, expected_lane[s][k].viol)) begin
              found = k;
            end
          end
          if (found >= 0) begin
            if (lane_latency < 0) lane_latency = expected_lane[s][found].due - cycle + 3;
            expected_lane[s].delete(found);
          end else begin
            string near = "";
            for (int k = 0; k < expected_lane[s].size(); k++) begin
              if (viol_equal(got, expected_lane[s][k].viol)) begin
                near = $sformatf(" (the model has it on lane %0d %0d clocks from here)",
                                 expected_lane[s][k].lane, expected_lane[s][k].due - cycle);
              end
            end
            fail($sformatf("sub %0d index %0d: unexpected event %s%s", s, i, viol_text(got), near));
          end
        end
      end
      while (expected_lane[s].size() > 0 && expected_lane[s][0].due <= cycle) begin
        fail($sformatf("sub %0d: expected event never seen: %s", s,
                       viol_text(expected_lane[s][0].viol)));
        void'(expected_lane[s].pop_front());
      end

      while (expected_time[s].size() > 0 && expected_time[s][0].due + 16 < cycle) begin
        fail($sformatf("sub %0d: time-driven report never seen: %s", s,
                       viol_text(expected_time[s][0].viol)));
        void'(expected_time[s].pop_front());
      end
    end
  endtask

  // the counts' latency is not fixed by the specification: found once, then held
  function automatic bit counts_at(int latency);
    longint at = cycle - latency;
    bit any = 0;
    if (at < 0) return 0;
    for (int r = 0; r < NumRules; r++) begin
      if (int'(viol_inc[r]) != count_history[at % HistoryDepth][r]) return 0;
      if (viol_inc[r] != 0) any = 1;
    end
    if (int'(skipped_inc) != skipped_history[at % HistoryDepth]) return 0;
    return any || skipped_inc != 0;
  endfunction

  task automatic check_counts();
    longint at;
    if (count_latency < 0) begin
      bit any = skipped_inc != 0;
      for (int r = 0; r < NumRules; r++) if (viol_inc[r] != 0) any = 1;
      if (!any) return;
      if (first_count_cycle >= 0 && counts_at(int'(cycle - first_count_cycle))) begin
        count_latency = int'(cycle - first_count_cycle);
      end else begin
        fail("viol_inc_o and skipped_inc_o match no recent clock of the model");
        count_latency = 3;
      end
      $display("viol_inc_o and skipped_inc_o follow lanes_i by %0d clocks", count_latency);
      // nothing the model counted earlier may have gone missing
      for (int k = count_latency + 1; k <= count_latency + 8 && k <= cycle; k++) begin
        int earlier = skipped_history[(cycle - k) % HistoryDepth];
        for (int r = 0; r < NumRules; r++) earlier += count_history[(cycle - k) % HistoryDepth][r];
        if (earlier != 0) fail("counts of the model before the first count of the checker");
      end
    end
    at = cycle - count_latency;
    for (int r = 0; r < NumRules; r++) begin
      int expected = at >= 0 ? count_history[at % HistoryDepth][r] : 0;
      if ($isunknown(viol_inc[r])) fail($sformatf("viol_inc_o[%0d] is X", r));
      dut_viol_total[r] += viol_inc[r];
      ref_viol_total[r] += expected;
      if (int'(viol_inc[r]) != expected) begin
        fail($sformatf("viol_inc_o[%0d] = %0d, expected %0d", r, viol_inc[r], expected));
      end
    end
    if ($isunknown(skipped_inc)) fail("skipped_inc_o is X");
    dut_skipped_total += skipped_inc;
    ref_skipped_total += at >= 0 ? skipped_history[at % HistoryDepth] : 0;
    if (int'(skipped_inc) != (at >= 0 ? skipped_history[at % HistoryDepth] : 0)) begin
      fail($sformatf("skipped_inc_o = %0d, expected %0d;%s", skipped_inc,
                     at >= 0 ? skipped_history[at % HistoryDepth] : 0,
                     at >= 0 ? skipped_detail[at % HistoryDepth] : ""));
    end
  endtask

  task automatic check_sample();
    if (margin_sample.valid === 1'b1) begin
      if (expected_sample.size() == 0) begin
        fail($sformatf("unexpected margin sample %s", margin_text(margin_sample)));
      end else begin
        sample_t e = expected_sample.pop_front();
        bit ts_ok = margin_sample.ts == e.sample.ts;
        for (int i = 0; i < e.ties; i++) if (margin_sample.ts == pd_ts_t'(e.tie_ts[i])) ts_ok = 1;
        if (margin_sample.margin != e.sample.margin || margin_sample.rule != e.sample.rule ||
            margin_sample.subch != e.sample.subch || margin_sample.rank != e.sample.rank ||
            margin_sample.bg != e.sample.bg || margin_sample.bank != e.sample.bank || !ts_ok) begin
          fail($sformatf("margin sample:\n   got      %s\n   expected %s",
                         margin_text(margin_sample), margin_text(e.sample)));
        end
        if (sample_latency < 0) begin
          sample_latency = cycle - e.cycle;
        end else if (cycle - e.cycle != sample_latency) begin
          fail($sformatf("margin sample latency %0d, earlier %0d", cycle - e.cycle,
                         sample_latency));
        end
      end
    end else if (margin_sample.valid !== 1'b0) begin
      fail("margin_sample_o valid is X");
    end
    while (expected_sample.size() > 0 && expected_sample[0].cycle + 16 < cycle) begin
      fail($sformatf("margin sample never seen: %s", margin_text(expected_sample[0].sample)));
      void'(expected_sample.pop_front());
    end
  endtask

  // delayed copies of the lanes, drops and released times
  task automatic check_copies();
    input_t past;
    if (output_delay < 0) begin
      bit any = 0;
      for (int s = 0; s < NumSubch; s++) if (lanes_out[s][0].valid === 1'b1) any = 1;
      if (!any) return;
      for (int d = 1; d < 16 && d <= cycle; d++) begin
        bit same = 1;
        past = input_history[(cycle - d) % HistoryDepth];
        for (int s = 0; s < NumSubch; s++) begin
          for (int i = 0; i < NumLanes; i++) begin
            pd_lane_t a = lanes_out[s][i];
            pd_lane_t b = past.lanes[s][i];
            a.row_known = 0;
            a.row = 0;
            if (a !== b) same = 0;
          end
        end
        if (same) begin
          output_delay = d;
          $display("lanes_o, drop_o and released_o follow their inputs by %0d clocks", d);
          break;
        end
      end
      if (output_delay < 0) fail("lanes_o matches no recent lanes_i");
      return;
    end
    if (cycle < output_delay) return;
    past = input_history[(cycle - output_delay) % HistoryDepth];
    for (int s = 0; s < NumSubch; s++) begin
      for (int i = 0; i < NumLanes; i++) begin
        pd_lane_t a = lanes_out[s][i];
        pd_lane_t b = past.lanes[s][i];
        a.row_known = 0;
        a.row = 0;
        if (a !== b) begin
          fail($sformatf("lanes_o[%0d][%0d] differs from its input (cmd %0d itime %0d, got cmd %0d itime %0d)",
                         s, i, b.cmd, b.itime, lanes_out[s][i].cmd, lanes_out[s][i].itime));
        end else if (b.valid && past.annotate[s][i]) begin
          if (lanes_out[s][i].row_known !== past.row_known[s][i] ||
              (past.row_known[s][i] && lanes_out[s][i].row !== past.row[s][i])) begin
            fail($sformatf("lanes_o[%0d][%0d] %s itime %0d: row_known %0d row %0h, expected %0d %0h",
                           s, i, b.cmd.name(), b.itime, lanes_out[s][i].row_known,
                           lanes_out[s][i].row, past.row_known[s][i], past.row[s][i]));
          end
        end
      end
      if (drop_out[s] !== past.drop[s]) fail($sformatf("drop_o[%0d] differs from its input", s));
      if (released_out[s] !== past.released[s]) begin
        fail($sformatf("released_o[%0d] = %0d, expected %0d", s, released_out[s],
                       past.released[s]));
      end
    end
  endtask

  task automatic check_watermark();
    for (int s = 0; s < NumSubch; s++) begin
      if ($isunknown(viol_wm[s])) fail($sformatf("viol_wm_o[%0d] is X", s));
      if (wm_valid && viol_wm[s] < wm_prev[s]) begin
        fail($sformatf("viol_wm_o[%0d] went back from %0d to %0d", s, wm_prev[s], viol_wm[s]));
      end
      wm_prev[s] = viol_wm[s];
    end
    wm_valid = 1;
  endtask

  task automatic check_reset_outputs();
    for (int s = 0; s < NumSubch; s++) begin
      for (int i = 0; i <= NumLanes; i++) begin
        if (viol[s][i].valid !== 1'b0) fail($sformatf("viol_o[%0d][%0d] valid in reset", s, i));
      end
      for (int i = 0; i < NumLanes; i++) begin
        if (lanes_out[s][i].valid !== 1'b0) fail($sformatf("lanes_o[%0d][%0d] valid in reset", s, i));
      end
      if (drop_out[s].valid !== 1'b0) fail($sformatf("drop_o[%0d] valid in reset", s));
    end
    if (viol_inc !== '0) fail("viol_inc_o not zero in reset");
    if (skipped_inc !== '0) fail("skipped_inc_o not zero in reset");
    if (margin_sample.valid !== 1'b0) fail("margin_sample_o valid in reset");
  endtask

  // one clock, at the falling edge: outputs checked, next inputs driven
  task automatic bench_clock();
    pd_slot_t slots[MaxSubch][PhasesPerClock];
    pd_lanes_t [NumSubch-1:0] lanes_next;
    pd_drop_t [NumSubch-1:0] drop_next;
    pd_itime_t [NumSubch-1:0] released_next;
    input_t record;

    if (!rst_ni) begin
      check_reset_outputs();
    end else begin
      check_events();
      check_counts();
      check_sample();
      check_copies();
      check_watermark();
    end

    if (release_reset) begin
      release_reset = 0;
      in_reset = 0;
      rst_ni = 1'b1;
      $display("[%0d] reset released", cycle);
    end

    // stimulus
    if (use_sched) begin
      if (in_reset) begin
        sched.next_clock(slots);
        foreach (slots[s, p]) slots[s][p] = '0;
      end else begin
        tap_slots(slots);
      end
    end else begin
      tap_slots(slots);
    end
    record = '{default: '0};
    if (!in_reset && load_clocks.exists(tap_clock)) begin
      load_value = {$urandom, $urandom};
      load_request = 1;
    end
    if (load_request && !in_reset) begin
      offset = load_value - tap_clock * PhasesPerClock;
      load_at = tap_clock * PhasesPerClock;
      load_held = 1;
    end
    if (in_reset) begin
      lanes_next = '0;
      drop_next = '0;
      released_next = '0;
      for (int r = 0; r < NumRules; r++) count_history[cycle % HistoryDepth][r] = 0;
      skipped_history[cycle % HistoryDepth] = 0;
    end else begin
      ingress(slots, lanes_next, drop_next, released_next);
      model_clock(lanes_next, drop_next, released_next, record);
      // the time base's stamp of the tap clock, which a load of that clock arrives with
      stamp_at = (tap_clock * PhasesPerClock + offset) & TsMask;
      tap_clock++;
    end
    load_request = 0;
    record.lanes = lanes_next;
    record.drop = drop_next;
    record.released = released_next;
    input_history[cycle % HistoryDepth] = record;

    lanes = lanes_next;
    drop = drop_next;
    released = released_next;
    enable = enable_now;
    load_seen = load_held;
    load_itime = pd_itime_t'(load_at);
    stamp_ts = pd_ts_t'(stamp_at);
    min_clear = clear_request;
    for (int r = 0; r < NumRules; r++) if (clear_request[r]) pdtm_min_clear(model, r);
    clear_request = '0;
    cycle++;
    if (cycle > max_cycles) begin
      fail($sformatf("cycle watchdog: the test ran past %0d clocks", max_cycles));
      finish_test();
    end
  endtask

  // the work of a clock sits in one process, so that the simulator builds it once
  event clock_done;

  always @(negedge clk) begin
    if (bench_started) bench_clock();
    ->clock_done;
  end

  task automatic step();
    @(clock_done);
  endtask

  task automatic run(longint clocks);
    for (longint i = 0; i < clocks; i++) step();
  endtask

  // idle clocks until every expected output has had time to appear
  task automatic drain(int clocks = 24);
    bit was_sched = use_sched;
    use_sched = 0;
    run(clocks);
    use_sched = was_sched;
  endtask

  task automatic apply_reset(int clocks);
    in_reset = 1;
    rst_ni = 1'b0;
    for (int s = 0; s < NumSubch; s++) begin
      skid[s].delete();
      expected_lane[s].delete();
      expected_time[s].delete();
    end
    expected_sample.delete();
    script.delete();
    foreach (count_history[i, r]) count_history[i][r] = 0;
    foreach (skipped_history[i]) skipped_history[i] = 0;
    // inputs in flight are lost with the reset
    foreach (input_history[i]) input_history[i] = '{default: '0};
    pdtm_reset(model);
    tap_clock = 0;
    offset = 0;
    load_held = 0;
    load_at = 0;
    stamp_at = 0;
    wm_valid = 0;
    run(clocks);
    // the first clock out of reset carries traffic
    release_reset = 1;
    step();
  endtask

  task automatic set_enable(bit value);
    enable_now = value;
    pdtm_set_enable(model, int'(value));
  endtask

  // end of a phase: totals, per-rule minima and the watermark's progress
  task automatic compare_totals(string where);
    drain();
    for (int r = 0; r < NumRules; r++) begin
      int margin, subch, rank, group, bank;
      longint ts;
      bit valid = pdtm_min_margin(model, r, margin, subch, rank, group, bank, ts);
      if (dut_viol_total[r] != ref_viol_total[r]) begin
        fail($sformatf("%s: rule %0d counted %0d, model %0d", where, r, dut_viol_total[r],
                       ref_viol_total[r]));
      end
      if (min_margin[r].valid !== valid) begin
        fail($sformatf("%s: MIN_MARGIN %0d valid %0d, model %0d", where, r, min_margin[r].valid,
                       valid));
      end else if (valid && (min_margin[r].margin != margin[SpacingWidth:0] ||
                             min_margin[r].rule != pd_rule_e'(r) || min_margin[r].subch != subch ||
                             min_margin[r].rank != rank || min_margin[r].bg != group ||
                             min_margin[r].bank != bank || min_margin[r].ts != pd_ts_t'(ts))) begin
        fail($sformatf("%s: MIN_MARGIN %0d is %s, model margin %0d sub %0d rank %0d bg %0d bank %0d ts %0h",
                       where, r, margin_text(min_margin[r]), margin, subch, rank, group, bank, ts));
      end
    end
    if (dut_skipped_total != ref_skipped_total) begin
      fail($sformatf("%s: skipped checks %0d, model %0d", where, dut_skipped_total,
                     ref_skipped_total));
    end
    for (int s = 0; s < NumSubch; s++) begin
      longint bound = longint'(input_history[(cycle - 16) % HistoryDepth].released[s]);
      if (longint'(viol_wm[s]) < bound) begin
        fail($sformatf("%s: viol_wm_o[%0d] = %0d trails released %0d of 16 clocks ago", where, s,
                       viol_wm[s], bound));
      end
    end
    if (pdtm_error_count(model) != 0) fail("the model reported stimulus errors");
  endtask

  // counts since the last reset of the totals
  function automatic void clear_totals();
    foreach (dut_viol_total[r]) dut_viol_total[r] = 0;
    foreach (ref_viol_total[r]) ref_viol_total[r] = 0;
    dut_skipped_total = 0;
    ref_skipped_total = 0;
  endfunction

  function automatic longint model_violations();
    longint total;
    total = 0;
    for (int r = 0; r < NumRules; r++) total += pdtm_viol_total(model, r);
    if (total != 0) begin
      for (int k = 0; k < model_events.size() && k < 10; k++) begin
        $display("   model event %s", viol_text(model_events[k]));
      end
    end
    return total;
  endfunction

  task automatic check_sched(string where);
    if (sched.errors != 0) begin
      fail($sformatf("%s: the host scheduler broke rules on its own:\n%s", where,
                     sched.error_text));
    end
  endtask

  // scripted commands, CK counted from the last reset
  function automatic void put(longint ck, pd_cmd_e cmd, int rank = 0, int group = 0, int bank = 0,
                    bit ap = 0, int addr = 0, int subch = 0);
    script_entry_t entry;
    entry.ck = ck;
    entry.subch = subch;
    entry.slot = '0;
    entry.slot.valid = 1'b1;
    entry.slot.cmd = cmd;
    entry.slot.ap = ap;
    entry.slot.rank = pd_rank_t'(rank);
    entry.slot.bg = pd_bg_t'(group);
    entry.slot.bank = pd_bank_t'(bank);
    entry.slot.addr = pd_addr_t'(addr);
    script.push_back(entry);
  endfunction

  function automatic void want(longint ck, int rule, int group, int bank, longint measured,
                     longint programmed, int subch = 0, int rank = -1, longint first = -1);
    script_expect_t e;
    e.ck = ck;
    e.subch = subch;
    e.rule = rule;
    e.group = group;
    e.bank = bank;
    e.measured = measured;
    e.programmed = programmed;
    e.rank = rank;
    e.first = first;
    script_expected.push_back(e);
  endfunction

  // A timing register that the model applies from the lanes of tap clock `tap` on. The
  // checker's timing_i changes a clock ahead of those lanes, with the lanes before them.
  function automatic void write_at(longint tap, int register_index, int value);
    script_write_t w;
    w.tap = tap;
    w.register_index = register_index;
    w.value = value;
    script_writes.push_back(w);
  endfunction

  task automatic apply_writes();
    while (script_writes.size() > 0 && script_writes[0].tap <= tap_clock) begin
      script_write_t w = script_writes.pop_front();
      pd_timing_t values = timing;
      if (w.tap < tap_clock) fail($sformatf("register write for tap clock %0d came too late", w.tap));
      values[w.register_index] = 16'(w.value);
      set_timing_all(values);
    end
  endtask

  function automatic void sort_script();
    script.sort() with (item.ck * MaxSubch + item.subch);
  endfunction

  // tap clocks from hold_from up to hold_to release nothing from the skid buffer, but tap clock open_at
  // releases open_count records
  task automatic run_script(string where, longint hold_from = -1, longint hold_to = -1, longint open_at = -1,
                            int open_count = 0);
    sort_script();
    script_writes.sort() with (item.tap);
    model_events.delete();
    while (script.size() > 0) begin
      release_cap = tap_clock >= hold_from && tap_clock < hold_to ? 0 : NumLanes;
      if (tap_clock == open_at) release_cap = open_count;
      if (script_caps.exists(tap_clock)) release_cap = script_caps[tap_clock];
      apply_writes();
      step();
    end
    release_cap = NumLanes;
    script_caps.delete();
    drain();
    // the model must agree with the hand-worked expectation
    foreach (script_expected[i]) begin
      int found = 0;
      foreach (model_events[k]) begin
        if (longint'(model_events[k].second_itime) == script_expected[i].ck &&
            model_events[k].subch == script_expected[i].subch &&
            (script_expected[i].rank < 0 || model_events[k].rank == script_expected[i].rank)) begin
          found = 1;
          if (model_events[k].rule != pd_rule_e'(script_expected[i].rule) ||
              model_events[k].bg != script_expected[i].group ||
              model_events[k].bank != script_expected[i].bank ||
              longint'(model_events[k].measured) != script_expected[i].measured ||
              longint'(model_events[k].programmed) != script_expected[i].programmed ||
              (script_expected[i].rank >= 0 && model_events[k].rank != script_expected[i].rank) ||
              (script_expected[i].first >= 0 &&
               longint'(model_events[k].first_itime) != script_expected[i].first)) begin
            fail($sformatf("%s: at CK %0d the model gave %s, the case expects rule %0d bg %0d bank %0d measured %0d programmed %0d rank %0d first %0d",
                           where, script_expected[i].ck, viol_text(model_events[k]),
                           script_expected[i].rule, script_expected[i].group,
                           script_expected[i].bank, script_expected[i].measured,
                           script_expected[i].programmed, script_expected[i].rank,
                           script_expected[i].first));
          end
        end
      end
      if (!found) begin
        fail($sformatf("%s: the model gave no event at CK %0d (rule %0d expected)", where,
                       script_expected[i].ck, script_expected[i].rule));
      end
    end
    if (model_events.size() != script_expected.size()) begin
      fail($sformatf("%s: the model gave %0d events, the case expects %0d", where,
                     model_events.size(), script_expected.size()));
      foreach (model_events[k]) $display("   model event %s", viol_text(model_events[k]));
    end
    script_expected.delete();
  endtask

  // one directed operation of the scheduler, checked against the model
  task automatic directed(int rule, bit inject_it, string where, int subch = 0,
                          bit reported = 1);
    longint events_before = model_event_total;
    int event_index = model_events.size();
    if (inject_it) sched.inject(rule, subch);
    else sched.exact(rule, subch);
    watch_rule = rule;
    watch_state = 0;
    watching = !(rule == R_REF_POSTPONE && inject_it);
    while (sched.directed_busy()) step();
    watching = 0;
    if (!sched.directed_ok) begin
      fail($sformatf("%s rule %0d: the scheduler could not run it: %s", where, rule,
                     sched.directed_message));
      return;
    end
    run(12);
    if (inject_it && !reported) begin
      if (model_events.size() != event_index) begin
        fail($sformatf("%s rule %0d: the model reported a disabled rule", where, rule));
      end
    end else if (inject_it) begin
      longint second = sched.final_time - sched_itime_base;
      int count = model_events.size() - event_index;
      if (count != 1) begin
        fail($sformatf("%s rule %0d: the model gave %0d events, one expected", where, rule,
                       count));
        for (int k = event_index; k < model_events.size(); k++) begin
          $display("   model event %s", viol_text(model_events[k]));
        end
      end else begin
        pd_viol_t e = model_events[event_index];
        if (e.rule != pd_rule_e'(rule) || longint'(e.second_itime) != second ||
            (rule >= R_REF_POSTPONE &&
             (longint'(e.measured) != sched.final_measured ||
              longint'(e.programmed) != sched.final_programmed ||
              longint'(e.first_itime) != sched.final_first_time - sched_itime_base))) begin
          fail($sformatf("%s rule %0d: the model gave %s; the scheduler broke it at itime %0d, first %0d, measured %0d, programmed %0d",
                         where, rule, viol_text(e), second, sched.final_first_time - sched_itime_base,
                         sched.final_measured, sched.final_programmed));
        end
      end
    end else begin
      if (model_event_total != events_before) begin
        fail($sformatf("%s rule %0d: the model reported a command that meets its limit", where,
                       rule));
        for (int k = event_index; k < model_events.size(); k++) begin
          $display("   model event %s", viol_text(model_events[k]));
        end
      end
      if (rule != R_REF_POSTPONE) begin
        int expected_state = 2;
        if (watch_state != expected_state) begin
          fail($sformatf("%s rule %0d: the model did not check the command (state %0d)", where,
                         rule, watch_state));
        end else if (rule >= R_REF_PULLIN && watch_margin != 0) begin
          fail($sformatf("%s rule %0d: margin %0d at the limit, 0 expected", where, rule,
                         watch_margin));
        end
      end
    end
  endtask

  // The refresh debt's bounds meet at a rank's first refresh only with both limits at zero.
  // Tests that aim at the limits hold them at zero until every rank has refreshed once and
  // its bounds have met, so the checker counts the debt the scheduler counts. The scheduler
  // refreshes again only after a rise, which keeps a second refresh out of that window.
  task automatic join_debt();
    pd_timing_t values = timing;
    pd_timing_t zero_limits = timing;
    int low = sched.refresh_low;
    int high = sched.refresh_high;
    bit all_started;
    zero_limits[T_REF_POSTPONE] = '0;
    zero_limits[T_REF_PULLIN] = '0;
    set_timing_all(zero_limits);
    sched.refresh_low = 1;
    sched.refresh_high = 1;
    do begin
      step();
      all_started = 1;
      for (int s = 0; s < NumSubch; s++) begin
        for (int r = 0; r < Cfg.NumRanks; r++) begin
          longint debt;
          if (!sched.debt_started[s][r] || !pdtm_debt(model, s, r, debt)) all_started = 0;
        end
      end
    end while (!all_started);
    // the checker's pipeline holds the last first refresh a few clocks longer
    run(8);
    for (int s = 0; s < NumSubch; s++) begin
      for (int r = 0; r < Cfg.NumRanks; r++) begin
        longint debt;
        if (!pdtm_debt(model, s, r, debt) || debt != longint'(sched.debt[s][r])) begin
          fail($sformatf("sub %0d rank %0d: the model's debt is not the scheduler's %0d",
                         s, r, sched.debt[s][r]));
        end
      end
    end
    set_timing_all(values);
    sched.refresh_low = low;
    sched.refresh_high = high;
  endtask

  // tests
  task automatic test_rules(bit inject_it);
    int only = -1;
    bit skip_long = $test$plusargs("skip_long");
    void'($value$plusargs("rule=%d", only));
    sched.random_traffic = 0;
    join_debt();
    run(20);
    for (int rule = 0; rule < NumRules; rule++) begin
      if (only >= 0 && rule != only) continue;
      // the other rules of the build cannot make these binding alone
      if (rule inside {R_RR_RANK, R_WW_RANK, R_RW_RANK, R_WR_RANK} && Cfg.NumRanks < 2) continue;
      if (rule == R_FAW && Cfg.NumBankGroups < 3) continue;
      // the count rules take tens of thousands of clocks to reach their limits
      if (skip_long && rule inside {R_REF_POSTPONE, R_REF_PULLIN, R_RAA_MMT}) continue;
      directed(rule, inject_it, inject_it ? "missed by one" : "met exactly");
    end
    compare_totals(inject_it ? "rules missed by one" : "rules met exactly");
    if (!inject_it && model_violations() != 0) fail("the model reported legal traffic");
  endtask

  task automatic test_soak(longint commands, bit tight);
    longint start = sched.total_issued;
    while (sched.total_issued - start < commands) begin
      run(1000);
      check_sched("soak");
    end
    compare_totals("soak");
    if (model_violations() != 0) fail("the model reported legal traffic");
    $display("soak: %0d commands, %0d clocks, lanes per clock %p", sched.total_issued - start,
             cycle, lanes_used);
  endtask

  task automatic test_same_bank();
    pd_timing_t tight = '0;
    tight[T_RCD] = 3;  tight[T_RP] = 2;  tight[T_RAS] = 5;  tight[T_RC] = 9;
    tight[T_RTP] = 3;  tight[T_WRPRE] = 4; tight[T_CCD_L] = 3; tight[T_CCD_S] = 3;
    tight[T_CCD_L_WR] = 4; tight[T_CCD_S_WR] = 3; tight[T_RRD_L] = 4; tight[T_RRD_S] = 3;
    tight[T_FAW] = 14; tight[T_WTR_L] = 5; tight[T_WTR_S] = 4; tight[T_RTW] = 3;
    tight[T_RR_RANK] = 3; tight[T_WW_RANK] = 3; tight[T_RW_RANK] = 4; tight[T_WR_RANK] = 5;
    tight[T_PPD] = 2; tight[T_RFC] = 12; tight[T_RFCSB] = 6; tight[T_REFSBRD] = 3;
    tight[T_REFI] = 400; tight[T_REF_POSTPONE] = 4; tight[T_REF_PULLIN] = 4;
    tight[T_RFM] = 9; tight[T_RFMSB] = 5; tight[T_RAAIMT] = 4; tight[T_RAAMMT] = 12;
    tight[T_RAA_REF_DEC] = 4; tight[T_MRD] = 3; tight[T_MRR] = 3; tight[T_XP] = 3;
    tight[T_PD] = 3; tight[T_XS] = 12; tight[T_CSL] = 3;

    // scripted commands to one bank inside one clock
    set_timing_all(tight);
    apply_reset(4);
    put(16, CMD_PREAB);
    put(24, CMD_REFAB);
    put(64, CMD_ACT, 0, 2, 1, 0, 'h155);
    put(67, CMD_RD, 0, 2, 1, 0, 'h10);
    put(70, CMD_RD, 0, 2, 1);
    put(72, CMD_WR, 0, 2, 1);
    want(72, R_RTW, 2, 1, 2, 3);
    put(80, CMD_ACT, 0, 3, 1);
    put(82, CMD_RD, 0, 3, 1);
    want(82, R_RCD, 3, 1, 2, 3);
    put(84, CMD_PREPB, 0, 3, 1);
    want(84, R_RAS, 3, 1, 4, 5);
    put(86, CMD_ACT, 0, 3, 1);
    want(86, R_RC, 3, 1, 6, 9);
    put(88, CMD_PREPB, 0, 2, 1);
    put(89, CMD_ACT, 0, 2, 1);
    want(89, R_RP, 2, 1, 1, 2);
    put(96, CMD_ACT, 0, 4, 0);
    put(99, CMD_RD, 0, 4, 0, 1);
    put(101, CMD_RD, 0, 4, 0);
    want(101, R_ILL_CAS_CLOSED, 4, 0, 2, 0);
    put(105, CMD_ACT, 0, 4, 0);
    put(108, CMD_WR, 0, 4, 0, 1);
    put(110, CMD_ACT, 0, 4, 0);
    want(110, R_RC, 4, 0, 5, 9);
    put(128, CMD_PREAB);
    run_script("same bank, one clock");

    // random traffic at these spacings, with violations of every rule
    sched = new(Cfg, tight, seed);
    sched.slack_percent = 5;
    sched.refresh_low = 0;
    sched.refresh_high = 1;
    apply_reset(4);
    use_sched = 1;
    join_debt();
    for (int round = 0; round < 4; round++) begin
      run(2000);
      check_sched("same bank");
      for (int rule = 0; rule < NumRules; rule++) begin
        if (rule inside {R_RR_RANK, R_WW_RANK, R_RW_RANK, R_WR_RANK} && Cfg.NumRanks < 2) continue;
        if (rule == R_FAW && Cfg.NumBankGroups < 3) continue;
        if ((rule + round) % 4 != 0) continue;
        directed(rule, 1, "same bank injection", round % NumSubch);
        run(50);
      end
    end
    compare_totals("same bank");
    $display("clocks with two lanes on one bank: %0d", same_bank_clocks);
    if (same_bank_clocks < 100) fail("too few clocks with two lanes on one bank");
  endtask

  task automatic test_multibank();
    longint t;
    apply_reset(4);
    put(8, CMD_PREAB);
    put(16, CMD_REFAB);
    put(24, CMD_PREAB, 1);
    put(32, CMD_REFAB, 1);

    // PREab against the latest of three ACTs
    t = 2000;
    put(t, CMD_ACT, 0, 0, 0);
    put(t + 8, CMD_ACT, 0, 1, 1);
    put(t + 16, CMD_ACT, 0, 2, 2);
    put(t + 156, CMD_PREAB);
    want(t + 156, R_RAS, 2, 2, 140, 141);

    // PREsb against the later of two RDs, bank index 1
    t = 4000;
    put(t, CMD_ACT, 0, 0, 1);
    put(t + 8, CMD_ACT, 0, 3, 1);
    put(t + 70, CMD_RD, 0, 0, 1);
    put(t + 150, CMD_RD, 0, 3, 1);
    put(t + 182, CMD_PRESB, 0, 0, 1);
    want(t + 182, R_RTP, 3, 1, 32, 33);

    // PREab against the later of two WRs
    t = 6000;
    put(t, CMD_ACT, 0, 0, 0);
    put(t + 8, CMD_ACT, 0, 1, 0);
    put(t + 70, CMD_WR, 0, 0, 0);
    put(t + 80, CMD_WR, 0, 1, 0);
    put(t + 279, CMD_PREAB);
    want(t + 279, R_WRPRE, 1, 0, 199, 200);

    // PREab over closed banks changes nothing, so RP follows the earlier close
    t = 8000;
    put(t, CMD_ACT, 0, 5, 3);
    put(t + 200, CMD_PREAB);
    put(t + 210, CMD_ACT, 0, 6, 2);
    put(t + 261, CMD_ACT, 0, 5, 3);
    want(t + 261, R_RP, 5, 3, 61, 62);
    put(t + 500, CMD_PREAB);

    // REFab with two open banks: the later ACT is the reference
    t = 10000;
    put(t, CMD_ACT, 0, 0, 0);
    put(t + 8, CMD_ACT, 0, 5, 3);
    put(t + 300, CMD_REFAB);
    want(t + 300, R_ILL_REF_OPEN, 5, 3, 292, 0);
    put(t + 1600, CMD_PREAB);

    // REFsb with its bank open in one group
    t = 13000;
    put(t, CMD_ACT, 0, 2, 1);
    put(t + 200, CMD_REFSB, 0, 0, 1);
    want(t + 200, R_ILL_REF_OPEN, 2, 1, 200, 0);
    put(t + 400, CMD_PREAB);

    // REFsb: ACT of an uncovered bank, then of a covered bank
    t = 16000;
    put(t, CMD_REFSB, 0, 0, 0);
    put(t + 131, CMD_ACT, 0, 3, 1);
    want(t + 131, R_REFSBRD, 3, 1, 131, 132);
    put(t + 571, CMD_ACT, 0, 3, 0);
    want(t + 571, R_RFCSB, 3, 0, 571, 572);
    put(t + 800, CMD_PREAB);
    put(t + 900, CMD_REFSB, 0, 0, 0);
    want(t + 900, R_ILL_REFSB_SET, 0, 0, 900, 0);

    // RFMab, then any command
    t = 19000;
    put(t, CMD_RFMAB);
    put(t + 879, CMD_ACT, 0, 1, 2);
    want(t + 879, R_RFM, 1, 2, 879, 880);
    put(t + 1100, CMD_PREAB);

    // RFMsb, then ACT of a covered and an uncovered bank
    t = 22000;
    put(t, CMD_RFMSB, 0, 0, 2);
    put(t + 100, CMD_ACT, 0, 4, 1);
    put(t + 439, CMD_ACT, 0, 4, 2);
    want(t + 439, R_RFMSB, 4, 2, 439, 440);
    put(t + 700, CMD_PREAB);

    // RFMab and SRE with a bank open
    t = 25000;
    put(t, CMD_ACT, 0, 7, 3);
    put(t + 300, CMD_RFMAB);
    want(t + 300, R_ILL_REF_OPEN, 7, 3, 300, 0);
    put(t + 1300, CMD_SRE);
    want(t + 1300, R_ILL_REF_OPEN, 7, 3, 1300, 0);
    put(t + 1400, CMD_SRX);
    put(t + 2800, CMD_PREAB);

    // REFab, then any command; other rank untouched
    t = 29000;
    put(t, CMD_REFAB);
    put(t + 10, CMD_ACT, 1, 0, 0);
    put(t + 1297, CMD_PREPB, 0, 3, 3);
    want(t + 1297, R_RFC, 3, 3, 1297, 1298);

    // a complete REFsb set counts as one refresh
    t = 32000;
    put(t, CMD_REFSB, 0, 0, 0);
    put(t + 132, CMD_REFSB, 0, 0, 1);
    put(t + 264, CMD_REFSB, 0, 0, 2);
    put(t + 396, CMD_REFSB, 0, 0, 3);
    put(t + 528, CMD_REFSB, 0, 0, 0);
    put(t + 700, CMD_PREAB, 1);

    // RFMsb with its bank open in one group
    t = 35000;
    put(t, CMD_ACT, 0, 2, 1);
    put(t + 300, CMD_RFMSB, 0, 0, 1);
    want(t + 300, R_ILL_REF_OPEN, 2, 1, 300, 0);
    put(t + 301, CMD_PRESB, 0, 0, 1);

    // PREsb against the later of two ACTs, bank index 3
    put(t + 1000, CMD_ACT, 0, 4, 3);
    put(t + 1010, CMD_ACT, 0, 6, 3);
    put(t + 1150, CMD_PRESB, 0, 0, 3);
    want(t + 1150, R_RAS, 6, 3, 140, 141);
    put(t + 1400, CMD_PREAB);
    run_script("multi-bank commands");
    compare_totals("multi-bank commands");
  endtask

  // refreshes pulled in, then a debt rise that leaves the debt below zero; the limits are
  // zero at the first refreshes so that the bounds meet
  task automatic test_postpone_margin();
    pd_timing_t zero_limits = timing;
    pd_timing_t values = timing;
    zero_limits[T_REF_POSTPONE] = '0;
    zero_limits[T_REF_PULLIN] = '0;
    set_timing_all(zero_limits);
    apply_reset(4);
    put(8, CMD_PREAB);
    put(16, CMD_REFAB);
    put(24, CMD_PREAB, 1);
    put(32, CMD_REFAB, 1);
    run_script("first refreshes with both limits at zero");
    set_timing_all(values);
    put(1314, CMD_REFAB);
    put(2612, CMD_REFAB);
    put(3910, CMD_REFAB);
    // rank 1 pulls in two complete REFsb sets
    for (int i = 0; i < 8; i++) put(1400 + 132 * i, CMD_REFSB, 1, 0, i % 4);
    // commands after each rise in the same clock: one on the rank, one on the other rank
    put(16 + 17160 + 1, CMD_MRR, 0);
    put(32 + 17160 + 3, CMD_MRR, 0);
    put(32 + 17160 + 400, CMD_MRR);
    run_script("postpone margin");
    want_min("postpone margin", R_REF_POSTPONE, 5, -1, 1, -1);
    compare_totals("postpone margin");
  endtask

  // Both limits are zero at the first refreshes, so the bounds meet, and are then written
  // to 4. The bounds are counts and keep their values across the write. Rank 0 pulls in five
  // REFab and is reported at the fifth. Rank 1 withholds its refreshes and is reported at
  // its fifth rise.
  task automatic test_limit_write();
    pd_timing_t zero_limits = timing;
    pd_timing_t values = timing;
    zero_limits[T_REF_POSTPONE] = '0;
    zero_limits[T_REF_PULLIN] = '0;
    values[T_REF_POSTPONE] = 4;
    values[T_REF_PULLIN] = 4;
    set_timing_all(zero_limits);
    apply_reset(4);
    put(8, CMD_PREAB);
    put(16, CMD_REFAB);
    put(24, CMD_PREAB, 1);
    put(32, CMD_REFAB, 1);
    run_script("first refreshes with both limits at zero");
    set_timing_all(values);
    run(4);
    for (int i = 1; i <= 5; i++) put(16 + 1298 * i, CMD_REFAB);
    want(16 + 1298 * 5, R_REF_PULLIN, 0, 0, 5, 4);
    want(32 + 5 * 17160, R_REF_POSTPONE, 0, 0, 5, 4);
    put(32 + 5 * 17160 + 100, CMD_PREAB, 1);
    run_script("limits written after the bounds met");
    compare_totals("limits written after the bounds met");
  endtask

  // References 2^24 - 1 CK and more before the later command. The open ACT is reported
  // against the time 2^24 - 1 CK back, which follows the load, so it does not straddle. The
  // second REFab keeps the first as its reference. tREFI is zero, so the debt never rises.
  task automatic test_horizon();
    localparam longint Horizon = 64'hFF_FFFF;
    longint reopen = 2000 + Horizon + 100;
    longint refresh = reopen + 6000;
    pd_timing_t values = team_timing();
    values[T_REFI] = 0;
    values[T_REF_POSTPONE] = 0;
    values[T_REF_PULLIN] = 0;
    set_timing_all(values);
    apply_reset(4);
    put(8, CMD_PREAB);
    put(16, CMD_REFAB);
    put(2000, CMD_ACT, 0, 1, 2, 0, 'h155);
    put(2040, CMD_ACT, 0, 3, 1, 0, 'h77);
    put(2090 + Horizon, CMD_RD, 0, 3, 1);
    put(reopen, CMD_ACT, 0, 1, 2, 0, 'h156);
    want(reopen, R_ILL_ACT_OPEN, 1, 2, Horizon, 0);
    put(reopen + 4000, CMD_PREAB);
    put(refresh, CMD_REFAB);
    want(refresh, R_REF_PULLIN, 0, 0, 1, 0);
    sort_script();
    while (tap_clock < 2048 / 8) step();
    load_value = 64'h0000_0100_0000_0000;
    load_request = 1;
    run_script("references past the horizon");
    foreach (model_events[k]) begin
      pd_viol_t e = model_events[k];
      longint first = e.rule == R_REF_PULLIN ? 16 : reopen - Horizon;
      if (longint'(e.first_itime) != first || e.straddle != (e.rule == R_REF_PULLIN) ||
          ((e.second_ts - e.first_ts) & TsMask) != longint'(e.second_itime - e.first_itime)) begin
        fail($sformatf("reference time or straddle past the horizon: %s", viol_text(e)));
      end
    end
    compare_totals("references past the horizon");
  endtask

  // Review case 17: legality and count rules against references left 70,000 CK
  // and more earlier, past any 16-bit timing register
  task automatic test_stale_refs();
    pd_timing_t tight = '0;
    tight[T_RCD] = 3;  tight[T_RP] = 2;  tight[T_RAS] = 5;  tight[T_RC] = 9;
    tight[T_RTP] = 3;  tight[T_WRPRE] = 4; tight[T_RRD_L] = 4; tight[T_RRD_S] = 3;
    tight[T_FAW] = 14; tight[T_PPD] = 2; tight[T_RFC] = 12; tight[T_REF_PULLIN] = 8;
    tight[T_RAAMMT] = 1; tight[T_RAAIMT] = 4; tight[T_RAA_REF_DEC] = 4;
    set_timing_all(tight);
    apply_reset(4);
    put(16, CMD_PREAB);
    put(64, CMD_ACT, 0, 2, 1, 0, 'h155);
    put(100, CMD_ACT, 0, 5, 2, 0, 'h77);
    put(200, CMD_ACT, 0, 3, 0, 0, 'h31);
    put(220, CMD_PREPB, 0, 3, 0);
    // ACT to the bank opened 75,000 CK earlier (RAA_MMT too)
    put(75064, CMD_ACT, 0, 2, 1, 0, 'h156);
    want(75064, R_ILL_ACT_OPEN, 2, 1, 75000, 0);
    // RD to the bank closed 80,000 CK earlier
    put(80220, CMD_RD, 0, 3, 0);
    want(80220, R_ILL_CAS_CLOSED, 3, 0, 80000, 0);
    // RAA against the bank's previous ACT, 90,020 CK earlier
    put(90220, CMD_ACT, 0, 3, 0, 0, 'h32);
    want(90220, R_RAA_MMT, 3, 0, 2, 1);
    // REFab with three banks open, the newest opened 69,844 CK earlier
    put(160064, CMD_REFAB);
    want(160064, R_ILL_REF_OPEN, 3, 0, 69844, 0);
    put(160200, CMD_PREAB);
    run_script("stale references");
    compare_totals("stale references");
  endtask

  // Legal refresh traffic across a reset: four refreshes pulled in before it, one more at
  // the next rise after it, then none until the true debt reaches the limit. A debt counted
  // from zero at the first REFab after the reset would pass the limit at CK 96,900, so the
  // bounds must keep this traffic unreported.
  task automatic test_reset_refresh();
    apply_reset(4);
    put(8, CMD_PREAB);
    put(16, CMD_REFAB);
    for (int i = 1; i <= 4; i++) put(16 + 1298 * i, CMD_REFAB);
    run_script("refresh before the reset");
    // the reset ends at 6100 of the old count; the true debt is -4 and rises next at 17176
    run(6100 / 8 - tap_clock);
    apply_reset(4);
    put(8, CMD_PREAB);
    put(17176 - 6100 + 24, CMD_REFAB);
    put(17176 - 6100 + 24 + 6 * 17160, CMD_REFAB);
    run_script("refresh after the reset");
    run(200);
    compare_totals("refresh across a reset");
    if (model_violations() != 0) begin
      fail("legal refresh traffic across a reset was reported");
    end
  endtask

  // Two ranks pass the postponement limit two CK apart in one clock, between
  // events of commands of the same clock. The events must leave in time order,
  // the command at a rise's own CK ahead of the report.
  task automatic test_post_order();
    pd_timing_t values = team_timing();
    values[T_REFI] = 256;
    values[T_REF_POSTPONE] = 1;
    values[T_REF_PULLIN] = 0;
    set_timing_all(values);
    apply_reset(4);
    put(8, CMD_PREAB, 0);
    put(10, CMD_PREAB, 1);
    put(17, CMD_REFAB, 0);
    put(19, CMD_REFAB, 1);
    // rank 0 rises at 273 and 529, rank 1 at 275 and 531; each RD is within tRFC
    put(528, CMD_RD, 0);
    put(532, CMD_RD, 0);
    put(534, CMD_RD, 0);
    want(528, R_RFC, 0, 0, 511, 1298);
    want(529, R_REF_POSTPONE, 0, 0, 2, 1);
    want(531, R_REF_POSTPONE, 0, 0, 2, 1);
    want(532, R_RFC, 0, 0, 515, 1298);
    want(534, R_RFC, 0, 0, 517, 1298);
    run_script("two postponement reports among command events");
    compare_totals("postponement order");
  endtask

  // The debt's bounds after a reset. Rank 0 withholds refreshes after its first REFab and is
  // reported only at the ninth rise, when the low bound passes the limit. Rank 1 pulls in nine
  // REFab after its first, and the ninth is the first that every history reports. Rank 0
  // does the same after an enable.
  task automatic test_refresh_bounds();
    apply_reset(4);
    put(8, CMD_PREAB);
    put(16, CMD_REFAB);
    put(24, CMD_PREAB, 1);
    put(32, CMD_REFAB, 1);
    for (int i = 1; i <= 9; i++) put(32 + 1298 * i, CMD_REFAB, 1);
    want(32 + 1298 * 9, R_REF_PULLIN, 0, 0, 5, 4);
    want(16 + 9 * 17160, R_REF_POSTPONE, 0, 0, 5, 4);
    put(16 + 9 * 17160 + 100, CMD_REFAB);
    put(32 + 9 * 17160 + 200, CMD_REFAB, 1);
    run_script("refresh debt bounds");
    begin
      longint debt;
      if (!pdtm_debt(model, 0, 0, debt) || debt != 4) fail("rank 0: the debt is not known as 4");
      if (!pdtm_debt(model, 0, 1, debt) || debt != 3) fail("rank 1: the debt is not known as 3");
    end

    // after an enable, rank 0 pulls in nine REFab past its first
    set_enable(0);
    run(2);
    set_enable(1);
    begin
      longint start = (tap_clock + 4) * PhasesPerClock;
      put(start, CMD_PREAB);
      for (int i = 0; i <= 10; i++) put(start + 8 + 1298 * i, CMD_REFAB);
      want(start + 8 + 1298 * 9, R_REF_PULLIN, 0, 0, 5, 4);
      want(start + 8 + 1298 * 10, R_REF_PULLIN, 0, 0, 6, 4);
    end
    run_script("refresh debt bounds after an enable");
    compare_totals("refresh debt bounds");
  endtask

  // Banks left open for 65,636 and 75,000 CK, then broken against their opening ACTs. The
  // first spacing is 100 above 2^16, so a stored time that wrapped would look like an RC
  // violation. No REFab is issued, so the refresh debt never rises.
  task automatic test_stale_open();
    apply_reset(4);
    put(8, CMD_PREAB);
    put(8, CMD_PREAB, 1, 0, 0, 0, 0, 1);
    put(2000, CMD_ACT, 0, 1, 2, 0, 'h2A5A5);
    put(2008, CMD_ACT, 0, 3, 1, 0, 'h1F00F);
    put(2100, CMD_ACT, 1, 5, 3, 0, 'h00123, 1);
    put(2200, CMD_RD, 0, 1, 2, 0, 'h10);
    put(2100 + 65636, CMD_ACT, 1, 5, 3, 0, 'h00456, 1);
    want(2100 + 65636, R_ILL_ACT_OPEN, 5, 3, 65636, 0, 1);
    put(77000, CMD_ACT, 0, 1, 2, 0, 'h3C3C3);
    want(77000, R_ILL_ACT_OPEN, 1, 2, 75000, 0);
    put(77008, CMD_RD, 0, 3, 1, 0, 'h5);
    put(77100, CMD_REFSB, 0, 0, 1);
    want(77100, R_ILL_REF_OPEN, 3, 1, 75092, 0);
    put(77300, CMD_PREPB, 0, 3, 1);
    put(77400, CMD_PREAB);
    put(77400, CMD_PREAB, 1, 0, 0, 0, 0, 1);
    run_script("stale opening ACT");
    compare_totals("stale opening ACT");
  endtask

  task automatic test_refresh(bit skid_lag);
    pd_timing_t values = team_timing();
    values[T_REFI] = 17160;
    values[T_REF_POSTPONE] = 4;
    set_timing_all(values);
    sched = new(Cfg, values, seed);
    sched.random_traffic = 1;
    apply_reset(4);
    use_sched = 1;
    join_debt();
    run(200);
    for (int round = 0; round < 2; round++) begin
      bit inject_it = round == 1;
      model_events.delete();
      if (inject_it) sched.inject(R_REF_POSTPONE, 0);
      else sched.exact(R_REF_POSTPONE, 0);
      while (sched.directed_busy()) begin
        // hold the skid buffer around the deadline so released lags the refresh
        if (skid_lag && sched.target_time != pd_host_sched::Never &&
            sched.clock_index * PhasesPerClock >= sched.target_time - 24 &&
            sched.clock_index * PhasesPerClock <= sched.target_time + 8) begin
          release_cap = 0;
        end else begin
          release_cap = NumLanes;
        end
        step();
      end
      // the refresh stays in the skid buffer a few clocks past its deadline
      if (skid_lag) run(5);
      release_cap = NumLanes;
      if (!sched.directed_ok) fail({"refresh at the limit: ", sched.directed_message});
      run(40);
      begin
        longint deadline = inject_it ? sched.final_time - sched_itime_base : -1;
        int found = 0;
        foreach (model_events[k]) begin
          if (model_events[k].rule == R_REF_POSTPONE) begin
            found++;
            if (longint'(model_events[k].second_itime) != deadline ||
                model_events[k].measured != 5 || model_events[k].programmed != 4) begin
              fail($sformatf("postponement report %s, deadline %0d", viol_text(model_events[k]),
                             deadline));
            end
          end
        end
        if (found != (inject_it ? 1 : 0)) begin
          fail($sformatf("round %0d: %0d postponement reports from the model", round, found));
        end
        if (model_events.size() != found) fail("reports other than the postponement");
      end
      model_events.delete();
      run(400);
    end
    if (skid_lag) begin
      $display("a REFab left the skid buffer up to %0d clocks after its tap clock", refresh_lag);
      if (refresh_lag < 3) fail("the refresh at the deadline did not wait in the skid buffer");
    end
    // pulled-in refreshes exactly to the limit and one beyond
    directed(R_REF_PULLIN, 0, "pull-in to the limit");
    run(100);
    directed(R_REF_PULLIN, 1, "pull-in one beyond");
    run(200);
    check_sched("refresh");
    compare_totals("refresh");
  endtask

  task automatic test_reset_mid();
    sched.refresh_low = 0;
    sched.refresh_high = 1;
    apply_reset(4);
    use_sched = 1;
    for (int round = 0; round < 6; round++) begin
      run(3000 + sched.below(3000));
      check_sched("reset in mid-traffic");
      apply_reset(1 + sched.below(6));
    end
    run(4000);
    compare_totals("reset in mid-traffic");
    if (model_violations() != 0) fail("the model reported legal traffic after a reset");
  endtask

  task automatic test_enable_mid();
    sched.refresh_low = 0;
    sched.refresh_high = 1;
    apply_reset(4);
    use_sched = 1;
    for (int round = 0; round < 6; round++) begin
      run(3000 + sched.below(3000));
      set_enable(0);
      run(1 + sched.below(200));
      set_enable(1);
      check_sched("enable in mid-traffic");
    end
    run(4000);
    compare_totals("enable in mid-traffic");
    if (model_violations() != 0) fail("the model reported legal traffic after an enable");
  endtask

  task automatic test_straddle();
    apply_reset(4);
    put(8, CMD_PREAB);
    put(16, CMD_REFAB);
    put(2000, CMD_ACT, 0, 1, 2);
    put(2061, CMD_RD, 0, 1, 2);
    want(2061, R_RCD, 1, 2, 61, 62);
    put(2100, CMD_ACT, 0, 3, 0);
    put(2161, CMD_WR, 0, 3, 0);
    want(2161, R_RCD, 3, 0, 61, 62);
    sort_script();
    model_events.delete();
    // load between the ACT at 2000 and the RD at 2061; none between the second pair
    while (tap_clock < 2000 / 8 + 3) step();
    load_value = 64'h0000_7000_0000_0000 - 5;
    load_request = 1;
    while (script.size() > 0) step();
    drain();
    foreach (model_events[k]) begin
      bit expect_straddle = model_events[k].second_itime == 2061;
      if (model_events[k].straddle != expect_straddle) begin
        fail($sformatf("straddle flag %0d on %s", model_events[k].straddle,
                       viol_text(model_events[k])));
      end
      if (((model_events[k].second_ts - model_events[k].first_ts) & TsMask) !=
          model_events[k].measured) begin
        fail("second_ts - first_ts differs from the measured spacing");
      end
    end
    if (model_events.size() != 2) fail("two RCD reports expected around the load");
    script_expected.delete();
    compare_totals("straddle");
  endtask

  // Backlogs of seven PREpbs of rank 1 a clock, up to 13 clocks on the checked subchannel or the other one,
  // ahead of an ACT and RD pair that breaks tRCD (1,000) or of a rise of rank 0 that breaks a postponement
  // limit of one (tREFI 512), with loads of random values in every clock, in random clocks, in every clock
  // outside the pair, in none, or in one clock of the pair and every clock after it. The flag of each event is
  // computed here from the loads, for the model's events and the checker's.
  task automatic test_straddle_backlog(bit postpone);
    localparam int Window = 64;
    localparam int Middle = 32;
    localparam int Gaps [6] = '{0, 1, 2, 3, 4, 6};
    pd_timing_t values;
    bit loaded [longint];
    longint loads [$];
    longint firsts [$];
    longint seconds [$];
    int subchs [$];
    int held [$];
    bit out [$];
    int lengths [$];
    int patterns [$];
    int cases;
    int rank_subch;
    int wrong [2];
    int due_count [2];
    int held_count [2];
    longint base;
    longint last_tap;
    longint first_refresh;
    longint offsets [longint];
    pd_viol_t events [$];
    if (!$value$plusargs("cases=%d", cases)) cases = 40;
    values = '0;
    values[T_RCD] = postpone ? 16'd0 : 16'd1000;
    values[T_RAAMMT] = 16'hFFFF;
    if (postpone) begin
      values[T_REFI] = 16'd512;
      values[T_REF_POSTPONE] = 16'd1;
    end
    set_timing_all(values);
    apply_reset(4);
    model_events.delete();
    rank_subch = $urandom_range(NumSubch - 1);
    base = 4;
    if (postpone) begin
      first_refresh = 8 * 3 + $urandom_range(7);
      put(8 * 2 + 2, CMD_PREAB, 0, 0, 0, 0, 0, rank_subch);
      put(first_refresh, CMD_REFAB, 0, 0, 0, 0, 0, rank_subch);
      // the window's middle clock holds the rise that the case checks, from the second on
      base = (first_refresh + 2 * 512) / 8 - Middle;
    end

    for (int k = 0; k < cases; k++) begin
      int mode;
      int subch;
      int other;
      int length;
      int stop;
      int gap;
      int first;
      int first_phase;
      int second_phase;
      int chosen;
      int pattern;
      bit used [Window][NumSubch][8];
      longint window;
      mode = k % 4;
      subch = postpone ? rank_subch : ((mode == 1 || mode == 2) ? NumSubch - 1 : 0);
      other = NumSubch - 1 - subch;
      length = ($urandom_range(2) == 0) ? 13 : $urandom_range(13, 1);
      stop = Middle + int'($urandom_range(5)) - 3;
      gap = postpone ? $urandom_range(26, 1) : Gaps[$urandom_range(5)];
      first = Middle - gap;
      window = base + longint'(k) * Window;
      foreach (used[c, s, p]) used[c][s][p] = 1'b0;

      // backlog on phases 1 to 7
      for (int c = stop - length + 1; c <= stop; c++) begin
        for (int p = 1; p < 8; p++) used[c][(mode < 2) ? subch : other][p] = 1'b1;
      end

      // a command in a backlog clock of its subchannel takes phase 0, the slot after a two-CK one stays empty
      first_phase = used[first][subch][1] ? 0 : $urandom_range(4);
      second_phase = (gap == 0) ? $urandom_range(6, first_phase + 2) : (used[Middle][subch][1] ? 0 : $urandom_range(6));
      if (postpone) begin
        if (k > 0) begin
          used[first][subch][first_phase] = 1'b0;
          put(8 * (window + first) + first_phase, CMD_REFAB, 0, 0, 0, 0, 0, subch);
          firsts.push_back(8 * (window + first) + first_phase);
        end else begin
          firsts.push_back(first_refresh);
          first = -1;
        end
        seconds.push_back(8 * (window + Middle) + first_refresh % 8);
      end else begin
        used[first][subch][first_phase] = 1'b0;
        if (first_phase < 7) used[first][subch][first_phase + 1] = 1'b0;
        used[Middle][subch][second_phase] = 1'b0;
        if (second_phase < 7) used[Middle][subch][second_phase + 1] = 1'b0;
        put(8 * (window + first) + first_phase, CMD_ACT, 0, 0, 0, 0, 'h100, subch);
        put(8 * (window + Middle) + second_phase, CMD_RD, 0, 0, 0, 0, $urandom_range(11'h7FF), subch);
        put(8 * (window + Window - 1), CMD_PREPB, 0, 0, 0, 0, 0, subch);
        firsts.push_back(8 * (window + first) + first_phase);
        seconds.push_back(8 * (window + Middle) + second_phase);
      end
      foreach (used[c, s, p]) begin
        if (used[c][s][p]) begin
          put(8 * (window + c) + p, CMD_PREPB, 1, $urandom_range(Cfg.NumBankGroups - 1),
              $urandom_range(Cfg.NumBanksPerGroup - 1), 0, 0, s);
        end
      end

      // loads
      pattern = (k / 4) % 5;
      chosen = (Middle > first) ? $urandom_range(Middle, first + 1) : -1;
      for (int c = 0; c < Window; c++) begin
        bit load;
        case (pattern)
          0: load = 1'b1;
          1: load = ($urandom_range(2) == 0);
          2: load = !(c > first && c <= Middle);
          3: load = 1'b0;
          default: load = (c == chosen || c > Middle);
        endcase
        if (load) begin
          loaded[window + c] = 1'b1;
          loads.push_back(8 * (window + c));
        end
      end
      subchs.push_back(subch);
      lengths.push_back(length);
      patterns.push_back(pattern);
      held.push_back(0);
      out.push_back(1'b0);
    end

    // the run, loads set ahead of their tap clocks, and the later command's (or the rise's) wait for release
    sort_script();
    keep_events = 1'b1;
    dut_log.delete();
    last_tap = base + longint'(cases) * Window + 8;
    while (tap_clock < last_tap) begin
      if (loaded.exists(tap_clock)) begin
        load_value = {$urandom, $urandom};
        load_request = 1;
      end
      step();
      offsets[tap_clock - 1] = offset;
      foreach (seconds[k]) begin
        if (!out[k] && tap_clock - 1 >= seconds[k] / 8) begin
          if (postpone) out[k] = longint'(released[subchs[k]]) > seconds[k];
          for (int i = 0; i < NumLanes; i++) begin
            if (!postpone && lanes[subchs[k]][i].valid && lanes[subchs[k]][i].cmd == CMD_RD &&
                longint'(lanes[subchs[k]][i].itime) == seconds[k]) begin
              out[k] = 1'b1;
            end
          end
          if (out[k]) held[k] = int'(tap_clock - 1 - seconds[k] / 8);
        end
      end
    end
    drain(40);
    keep_events = 1'b0;
    if (drop_count != 0) fail($sformatf("%0d commands dropped at the skid buffer", drop_count));

    // the model's events against the rule, and the checker's flag beside them
    foreach (model_events[e]) begin
      if (model_events[e].rule == (postpone ? R_REF_POSTPONE : R_RCD)) events.push_back(model_events[e]);
    end
    if (events.size() != cases || model_events.size() != cases) begin
      fail($sformatf("the model gave %0d events, %0d of the rule, %0d expected", model_events.size(),
                     events.size(), cases));
    end
    wrong = '{0, 0};
    due_count = '{0, 0};
    held_count = '{0, 0};
    foreach (events[k]) begin
      bit due;
      int between;
      int found;
      longint first_ts;
      longint second_ts;
      if (k >= cases) break;
      // both timestamps in the base that stamps the clock of the later command or the rise
      second_ts = (seconds[k] + offsets[seconds[k] / 8]) & TsMask;
      first_ts = (firsts[k] + offsets[seconds[k] / 8]) & TsMask;
      between = 0;
      foreach (loads[i]) if (loads[i] > firsts[k] && loads[i] <= seconds[k]) between++;
      due = between > 0;
      due_count[due]++;
      if (held[k] > 0) held_count[due]++;
      if (longint'(events[k].first_itime) != firsts[k] || longint'(events[k].second_itime) != seconds[k] ||
          events[k].subch != subchs[k]) begin
        fail($sformatf("case %0d: the model's event %s, planned CK %0d and %0d on subchannel %0d", k,
                       viol_text(events[k]), firsts[k], seconds[k], subchs[k]));
      end
      if (events[k].straddle != due) begin
        fail($sformatf("case %0d: the model's straddle flag %0d, %0d loads after CK %0d and up to CK %0d", k,
                       events[k].straddle, between, firsts[k], seconds[k]));
      end
      if (longint'(events[k].first_ts) != first_ts || longint'(events[k].second_ts) != second_ts) begin
        fail($sformatf("case %0d: the model's timestamps %0h and %0h, %0h and %0h in the base of clock %0d", k,
                       events[k].first_ts, events[k].second_ts, first_ts, second_ts, seconds[k] / 8));
      end
      found = 0;
      foreach (dut_log[i]) begin
        if (dut_log[i].rule == events[k].rule && dut_log[i].subch == events[k].subch &&
            dut_log[i].second_itime == events[k].second_itime) begin
          found++;
          if (dut_log[i].straddle != due) wrong[due]++;
          if (longint'(dut_log[i].first_ts) != first_ts || longint'(dut_log[i].second_ts) != second_ts) begin
            fail($sformatf("case %0d: the checker's timestamps %0h and %0h, %0h and %0h in the base of clock %0d",
                           k, dut_log[i].first_ts, dut_log[i].second_ts, first_ts, second_ts, seconds[k] / 8));
          end
        end
      end
      if (found != 1) fail($sformatf("case %0d: the checker gave %0d events for it", k, found));
      $display("case %0d: subch %0d, backlog of %0d clocks on the %s subchannel, CK %0d to %0d, held %0d clocks, loads pattern %0d, %0d between, straddle due %0d",
               k, subchs[k], lengths[k], (k % 4 < 2) ? "same" : "other", firsts[k], seconds[k], held[k],
               patterns[k], between, due);
    end
    $display("straddle due 1 in %0d (%0d held in the skid buffer), due 0 in %0d (%0d held)", due_count[1],
             held_count[1], due_count[0], held_count[0]);
    $display("the checker's flag wrong in %0d of %0d where 1 is due and in %0d of %0d where 0 is due", wrong[1],
             due_count[1], wrong[0], due_count[0]);
    if (held_count[1] == 0 || held_count[0] == 0) fail("the run did not make both values due under a backlog");
    compare_totals(postpone ? "straddle of postponement reports" : "straddle of pairs");
  endtask

  // Loads in every tap clock while the skid buffer holds lanes back, so that a lane and a
  // rise reach the rules many loads after their own clock. The rise that passes the limit
  // waits behind a precharge held `hold` clocks, and so does the REFab that breaks
  // REF_PULLIN. The RCD pair waits behind seven precharges a clock, of which five leave a
  // clock, and then `hold` clocks without release. A later pair straddles the last load
  // after it has left the window, and a pair after that straddles none. Three loads right
  // after reset fall while the window still starts before clock 0.
  task automatic test_load_backlog();
    int hold = 8;
    longint interval;
    longint rise;
    longint pull;
    longint base;
    longint act;
    longint rd;
    longint load_end;
    longint far_act;
    longint far_rd;
    longint late_act;
    longint late_rd;
    pd_timing_t values = '0;
    void'($value$plusargs("hold=%d", hold));
    interval = hold + 16 > 32 ? hold + 16 : 32;
    rise = 20 + 2 * interval * PhasesPerClock;
    pull = (rise / PhasesPerClock + hold + 8) * PhasesPerClock;
    base = pull / PhasesPerClock + hold + 4;
    act = (base + 7) * PhasesPerClock;
    rd = (base + 9) * PhasesPerClock;
    load_end = base + 16 + hold;
    far_act = (load_end - 4) * PhasesPerClock + 3;
    far_rd = (load_end + 64) * PhasesPerClock;
    late_act = far_rd + 80;
    late_rd = late_act + 10;
    values[T_RCD] = 1000;
    values[T_RAAMMT] = 16'hFFFF;
    values[T_REFI] = 16'(interval * PhasesPerClock);
    values[T_REF_POSTPONE] = 1;
    set_timing_all(values);
    apply_reset(4);
    // three loads while the window starts before clock 0, then one in every clock
    load_clocks.delete();
    for (longint c = 1; c < 4; c++) load_clocks[c] = 1;
    for (longint c = rise / PhasesPerClock - 6; c < load_end; c++) load_clocks[c] = 1;

    // rank 0 passes its limit at its second rise, then refreshes three times ahead
    put(8, CMD_PREAB);
    put(12, CMD_PREAB, 1);
    put(20, CMD_REFAB);
    put(rise - 4, CMD_PREPB, 1, 3, 0);
    want(rise, R_REF_POSTPONE, 0, 0, 2, 1);
    for (longint c = rise / PhasesPerClock; c < rise / PhasesPerClock + hold; c++) script_caps[c] = 0;
    rise_watch = rise;
    rise_lag = -1;
    put(pull - 48, CMD_REFAB);
    put(pull - 24, CMD_REFAB);
    put(pull, CMD_REFAB);
    want(pull, R_REF_PULLIN, 0, 0, 1, 0);
    for (longint c = pull / PhasesPerClock; c < pull / PhasesPerClock + hold; c++) script_caps[c] = 0;
    write_at(pull / PhasesPerClock + hold + 2, T_REFI, 0);

    // precharges of rank 1 in phases 1 to 7 of ten clocks around the pair
    for (longint c = base; c < base + 10; c++) begin
      for (int p = 1; p < PhasesPerClock; p++) begin
        put(c * PhasesPerClock + p, CMD_PREPB, 1, int'($urandom_range(7)), int'($urandom_range(3)));
      end
    end
    put(act, CMD_ACT, 0, 0, 0, 0, 'h100);
    put(rd, CMD_RD, 0, 0, 0);
    want(rd, R_RCD, 0, 0, rd - act, 1000);
    for (longint c = base + 10; c < base + 10 + hold; c++) script_caps[c] = 0;

    put(far_act, CMD_ACT, 0, 1, 1, 0, 'h101);
    put(far_rd, CMD_RD, 0, 1, 1);
    want(far_rd, R_RCD, 1, 1, far_rd - far_act, 1000);
    put(late_act, CMD_ACT, 0, 2, 2, 0, 'h102);
    put(late_rd, CMD_RD, 0, 2, 2);
    want(late_rd, R_RCD, 2, 2, late_rd - late_act, 1000);

    lag_watch.delete();
    lag_watch[rd] = -1;
    lag_watch[pull] = -1;
    run_script("loads during a backlog");
    load_clocks.delete();
    rise_watch = -1;

    foreach (model_events[k]) begin
      pd_viol_t e = model_events[k];
      bit expect_straddle = longint'(e.second_itime) != late_rd;
      if (e.straddle != expect_straddle) begin
        fail($sformatf("model straddle flag %0d on %s", e.straddle, viol_text(e)));
      end
    end
    $display("the RD left %0d clocks after its tap clock, the REFab %0d, and the rise was taken %0d clocks late",
             lag_watch[rd], lag_watch[pull], rise_lag);
    if (lag_watch[rd] < hold + 3 || lag_watch[pull] < hold || rise_lag < hold) begin
      fail("the lanes or the rise did not wait as planned");
    end
    compare_totals("loads during a backlog");
  endtask

  task automatic test_skid_drop();
    pd_timing_t values = team_timing();
    values[T_PPD] = 1;
    set_timing_all(values);
    sched = new(Cfg, values, seed);
    // a drop restarts the checker's refresh debt, so refreshes stay near their schedule
    sched.refresh_low = 0;
    sched.refresh_high = 1;
    apply_reset(4);
    use_sched = 1;
    for (int round = 0; round < 4; round++) begin
      run(3000);
      // precharges on every CK overfill the skid buffer
      sched.burst_precharge = 1;
      run(30);
      sched.burst_precharge = 0;
      check_sched("skid drop");
    end
    run(6000);
    compare_totals("skid drop");
    $display("commands dropped at the skid buffer: %0d", drop_count);
    if (drop_count == 0) fail("the burst dropped nothing");
    if (model_violations() != 0) fail("the model reported legal traffic around drops");
  endtask

  // Rank 1 fills the skid buffer with PREpb on every CK of four clocks while it
  // releases nothing, and rank 0 then loses one PREpb in each of `drops` clocks.
  // The drops make rank 0 unknown, so the first ACT behind them, `gap` clocks
  // after the last drop, is not checked against the bank that an ACT before
  // the burst left open. A second ACT is checked against the first. With
  // `only_act` every rule but ILL_ACT_OPEN and RC is disabled, so that nothing
  // else is checked while the burst drains.
  task automatic test_held_drops(int drops, bit only_act, int gap = 2);
    pd_timing_t values = team_timing();
    longint fill = 20;
    longint after = (fill + 3 + drops + gap) * PhasesPerClock;
    values[T_PPD] = 1;
    set_timing_all(values);
    if (only_act) set_rule_enable((64'd1 << R_ILL_ACT_OPEN) | (64'd1 << R_RC));
    apply_reset(4);
    drop_count = 0;
    put(8, CMD_PREAB);
    put(100, CMD_ACT, 0, 1, 2, 0, 'h1234);
    for (longint ck = fill * PhasesPerClock; ck < (fill + 4) * PhasesPerClock; ck++) begin
      put(ck, CMD_PREPB, 1, int'(ck % 8), int'((ck / 8) % 4));
    end
    for (int i = 0; i < drops; i++) put((fill + 4 + i) * PhasesPerClock, CMD_PREPB, 0, 3, 0);
    put(after, CMD_ACT, 0, 1, 2, 0, 'h2345);
    put(after + 240, CMD_ACT, 0, 1, 2, 0, 'h3456);
    want(after + 240, R_ILL_ACT_OPEN, 1, 2, 240, 0);
    run_script($sformatf("%0d held drops", drops), fill, fill + 4 + drops);
    if (drop_count != drops) begin
      fail($sformatf("%0d commands dropped, %0d expected", drop_count, drops));
    end
    compare_totals($sformatf("%0d held drops", drops));
  endtask

  // Nine clocks of rank 0 drops behind a full skid buffer that releases nothing overflow the eight held
  // drop clocks, so the ninth starts a span of the rank. One clock then releases two records, a PREab and
  // an ACT of rank 0 take their places, and drops of rank 0 in the next two clocks extend the span over
  // them. Both commands find the rank unknown and leave it so: the ACT's tRP check, which separate drops
  // would report, is skipped. After the release rank 0 stays unknown until a PREab of its own.
  task automatic test_drop_span();
    localparam longint Fill = 20;
    localparam longint Open = Fill + 4 + 9;
    localparam longint Inside = 8 * (Open + 1);
    localparam longint Later = 8 * (Open + 12);
    pd_timing_t values = team_timing();
    values[T_PPD] = 1;
    set_timing_all(values);
    set_rule_enable((64'd1 << R_RP) | (64'd1 << R_ILL_ACT_OPEN));
    apply_reset(4);
    drop_count = 0;
    put(8, CMD_PREAB);
    put(16, CMD_PREAB, 1);
    for (longint ck = Fill * PhasesPerClock; ck < (Fill + 4) * PhasesPerClock; ck++) begin
      put(ck, CMD_PREPB, 1, int'(ck % 8), int'((ck / 8) % 4));
    end
    for (int i = 0; i < 9; i++) put((Fill + 4 + i) * PhasesPerClock, CMD_PREPB, 0, 3, 0);
    put(Inside, CMD_PREAB, 0);
    put(Inside + 2, CMD_ACT, 0, 1, 2, 0, 'h1234);
    put(Inside + 8, CMD_PREPB, 0, 3, 1);
    put(Inside + 16, CMD_PREPB, 0, 3, 2);

    // after the span: an ACT to a bank of unknown state, then a PREab and an ACT inside tRP
    put(Later, CMD_ACT, 0, 2, 1, 0, 'h2345);
    put(Later + 80, CMD_PREAB, 0);
    put(Later + 88, CMD_ACT, 0, 2, 1, 0, 'h3456);
    want(Later + 88, R_RP, 2, 1, 8, 62);
    run_script("drop span", Fill, Open + 3, Open, 2);
    if (drop_count != 11) begin
      fail($sformatf("%0d commands dropped, 11 expected", drop_count));
    end
    // tRP and the open-state check of the ACT inside the span and of the first ACT after it
    if (pdtm_skipped_total(model) != 4) begin
      fail($sformatf("the model skipped %0d checks, 4 expected", pdtm_skipped_total(model)));
    end
    compare_totals("drop span");
  endtask

  // A debt rise of one rank and a skid drop of a command of that rank one CK later fall
  // between the same two lanes of one clock. The other rank fills the skid buffer while it
  // releases nothing, so the drop reaches the checker long before `released` passes the
  // rise. With `two_ranks` the same clock first drops a command of the filling rank, ahead
  // of the rise. The report is due at the rise in both forms. With `at_rise` the drop falls at
  // the rise's own CK instead, where it goes first and no report is due. The younger ACT of
  // the refreshing rank, to a bank left open before the drop, is skipped in every form.
  task automatic test_drop_rise(bit two_ranks, bit at_rise = 0);
    localparam int Fill = 58;
    localparam longint Rise = 532;
    localparam longint Younger = 544;
    pd_timing_t values = team_timing();
    int ref_rank = two_ranks ? 1 : 0;
    int fill_rank = 1 - ref_rank;
    int reports = 0;
    values[T_REFI] = 256;
    values[T_REF_POSTPONE] = 1;
    values[T_REF_PULLIN] = 0;
    values[T_PPD] = 1;
    values[T_RFC] = 40;
    set_timing_all(values);
    apply_reset(4);
    drop_count = 0;

    // the refreshing rank rises at 276 and 532, and passes the limit at 532
    put(8, CMD_PREAB, ref_rank);
    put(20, CMD_REFAB, ref_rank);
    put(100, CMD_ACT, ref_rank, 1, 2, 0, 'h1234);
    put(16, CMD_PREAB, fill_rank);

    // 32 precharges to closed banks fill the skid buffer, which holds them to clock 66
    for (longint ck = Fill * PhasesPerClock; ck < (Fill + 4) * PhasesPerClock; ck++) begin
      put(ck, CMD_PREPB, fill_rank, int'(ck % 8), int'((ck / 8) % 4));
    end
    if (two_ranks) put(Rise - 3, CMD_PREPB, fill_rank, 3, 0);
    put(at_rise ? Rise : Rise + 1, CMD_PREPB, ref_rank, 3, 0);

    // leaves in the clock that releases the last two precharges, behind the rise and the drop
    put(Younger, CMD_ACT, ref_rank, 1, 2, 0, 'h2345);
    if (!at_rise) want(Rise, R_REF_POSTPONE, 0, 0, 2, 1);
    skip_watch_itime = Younger;
    skip_watch_mask = 0;
    skip_watch_before = -1;
    run_script("drop around a rise", Fill, Fill + 9);

    foreach (model_events[k]) begin
      pd_viol_t e = model_events[k];
      if (e.rule != R_REF_POSTPONE) continue;
      reports++;
      if (e.rank != ref_rank || e.first_itime != 20 || e.first_cmd != CMD_REFAB ||
          e.second_cmd != CMD_NONE) begin
        fail($sformatf("postponement report not paired with the REFab at 20: %s", viol_text(e)));
      end
    end
    if (reports != (at_rise ? 0 : 1)) begin
      fail($sformatf("%0d postponement reports from the model, %0d expected", reports,
                     at_rise ? 0 : 1));
    end
    if (drop_count != (two_ranks ? 2 : 1)) begin
      fail($sformatf("%0d commands dropped, %0d expected", drop_count, two_ranks ? 2 : 1));
    end
    if (skip_watch_before < 0 || skip_watch_before >= Rise) begin
      fail($sformatf("the ACT at %0d left behind CK %0d, not behind a lane older than the rise",
                     Younger, skip_watch_before));
    end
    if (!skip_watch_mask[R_ILL_ACT_OPEN] || !skip_watch_mask[R_RC] ||
        !skip_watch_mask[R_RFC]) begin
      fail($sformatf("the ACT at %0d after the drop was checked (skips %h)", Younger,
                     skip_watch_mask));
    end
    skip_watch_itime = -1;
    compare_totals("drop around a rise");
  endtask

  // refresh rules alone, every timing register but the refresh interval and limits at zero
  task automatic refresh_only(int interval, int postpone, int pullin);
    pd_timing_t values = '0;
    values[T_REFI] = 16'(interval);
    values[T_REF_POSTPONE] = 16'(postpone);
    values[T_REF_PULLIN] = 16'(pullin);
    set_timing_all(values);
    set_rule_enable((64'd1 << R_REF_POSTPONE) | (64'd1 << R_REF_PULLIN));
  endtask

  // Totals and minima once the last rise before the end of the drain is 11 clocks old, so
  // that its margin has reached MIN_MARGIN. `phase` is the latest CK of the ranks' rises.
  task automatic ref_totals(string where, longint phase, longint interval);
    if (interval > 0) begin
      while (((((tap_clock + 24) * PhasesPerClock - phase) % interval) + interval) % interval < 88) begin
        step();
      end
    end
    compare_totals(where);
  endtask

  // the reference model's minimum margin of a rule, where a negative subchannel, rank or
  // time is not compared
  task automatic want_min(string what, int rule, int margin_want, int subch_want, int rank_want,
                          longint ts_want);
    int margin, subch, rank, group, bank;
    longint ts;
    if (!pdtm_min_margin(model, rule, margin, subch, rank, group, bank, ts) ||
        margin != margin_want || (subch_want >= 0 && subch != subch_want) ||
        (rank_want >= 0 && rank != rank_want) || (ts_want >= 0 && ts != ts_want)) begin
      fail($sformatf("%s: model minimum %0d on sub %0d rank %0d at %0d, %0d on sub %0d rank %0d at %0d expected",
                     what, margin, subch, rank, ts, margin_want, subch_want, rank_want, ts_want));
    end
  endtask

  // Five REFab of rank 0 in one clock on each subchannel, held in the skid buffer over the
  // rise of the rank, which falls behind lane 3 on subchannel 0 and behind lane 2 on
  // subchannel 1. The refreshes ahead count against the high bound one by one, the rise
  // lifts it between two lanes and each pull-in report pairs with the lane just ahead.
  task automatic test_ref_lanes();
    refresh_only(128, 1, 2);
    apply_reset(4);
    put(16, CMD_REFAB, 0, 0, 0, 0, 0, 0);
    put(17, CMD_REFAB, 0, 0, 0, 0, 0, 1);
    for (int i = 0; i < 5; i++) begin
      put(141 + i, CMD_REFAB, 0, 0, 0, 0, 0, 0);
      put(143 + i, CMD_REFAB, 0, 0, 0, 0, 0, 1);
    end
    want(144, R_REF_PULLIN, 0, 0, 3, 2, 0, 0, 143);
    want(145, R_REF_PULLIN, 0, 0, 3, 2, 0, 0, 144);
    want(147, R_REF_PULLIN, 0, 0, 3, 2, 1, 0, 146);
    // the low bound sits at its floor with skip after the clock, so it passes the limit
    // only at the fifth rise
    want(784, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 145);
    want(785, R_REF_POSTPONE, 0, 0, 2, 1, 1, 0, 147);
    put(1000, CMD_MRR, 1, 0, 0, 0, 0, 0);
    run_script("five refreshes a clock across a rise", 17, 19);
    want_min("five refreshes a clock across a rise", R_REF_PULLIN, -1, 0, -1, 144);
    ref_totals("five refreshes a clock across a rise", 17, 128);
  endtask

  // REFsb and REFab mixed in one clock. The REFab empties the set, so the REFsb behind it
  // starts a new set and the set completes only in a later clock. A later clock completes
  // a set and then takes a REFab.
  task automatic test_ref_mix();
    refresh_only(0, 0, 1);
    apply_reset(4);
    put(16, CMD_REFAB);
    put(200, CMD_REFSB, 0, 0, 0);
    put(201, CMD_REFSB, 0, 0, 1);
    put(202, CMD_REFSB, 0, 0, 2);
    put(203, CMD_REFAB);
    put(204, CMD_REFSB, 0, 0, 3);
    put(304, CMD_REFSB, 0, 0, 0);
    put(305, CMD_REFSB, 0, 0, 1);
    put(306, CMD_REFSB, 0, 0, 2);
    want(306, R_REF_PULLIN, 0, 2, 2, 1, 0, 0, 203);
    for (int b = 0; b < 4; b++) put(400 + b, CMD_REFSB, 0, 0, b);
    put(404, CMD_REFAB);
    want(403, R_REF_PULLIN, 0, 3, 3, 1, 0, 0, 306);
    want(404, R_REF_PULLIN, 0, 0, 4, 1, 0, 0, 403);
    run_script("REFab and REFsb in one clock");
    compare_totals("REFab and REFsb in one clock");
  endtask

  // Both ranks sit at the postponement limit before their rises at 400 and 401, in one
  // clock. Rank 0 refreshes at its rise's own CK and is not reported. Rank 1 refreshes one
  // CK after its rise and is reported there.
  task automatic test_ref_limit_lanes();
    refresh_only(128, 2, 0);
    apply_reset(4);
    put(16, CMD_REFAB, 0);
    put(17, CMD_REFAB, 1);
    put(400, CMD_REFAB, 0);
    put(402, CMD_REFAB, 1);
    put(403, CMD_REFAB, 0);
    put(404, CMD_REFAB, 1);
    want(401, R_REF_POSTPONE, 0, 0, 3, 2, 0, 1, 17);
    put(450, CMD_MRR, 0);
    run_script("refreshes at and after the rise in one clock");
    want_min("refreshes at and after the rise in one clock", R_REF_POSTPONE, -1, -1, 1, 401);
    ref_totals("refreshes at and after the rise in one clock", 17, 128);
  endtask

  // A REFsb set that completes at the rise's CK counts before the rise (subchannel 0), one
  // that completes a CK later counts after it (subchannel 1). All four REFsb of each
  // subchannel leave in the clock that passes the rise.
  task automatic test_ref_set_rise();
    refresh_only(128, 1, 0);
    apply_reset(4);
    put(16, CMD_REFAB, 0, 0, 0, 0, 0, 0);
    put(16, CMD_REFAB, 0, 0, 0, 0, 0, 1);
    for (int b = 0; b < 4; b++) begin
      put(269 + b, CMD_REFSB, 0, 0, b, 0, 0, 0);
      put(270 + b, CMD_REFSB, 0, 0, b, 0, 0, 1);
    end
    want(272, R_REF_POSTPONE, 0, 0, 2, 1, 1, 0, 16);
    want(400, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 272);
    want(400, R_REF_POSTPONE, 0, 0, 2, 1, 1, 0, 273);
    put(300, CMD_MRR, 1);
    run_script("REFsb set completed at the rise", 33, 34);
    ref_totals("REFsb set completed at the rise", 16, 128);
  endtask

  // A held high bound meets three REFab in the clock that also takes the rise. The first
  // REFab only releases it, so the third is the first beyond the pull-in limit. The low
  // bound ends the clock at its floor with skip, which delays the postponement report to
  // the fourth rise.
  task automatic test_ref_held();
    refresh_only(128, 1, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    for (int i = 0; i < 3; i++) put(148 + i, CMD_REFAB);
    want(150, R_REF_PULLIN, 0, 0, 1, 0, 0, 0, 149);
    want(528, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 150);
    put(400, CMD_MRR, 1);
    run_script("held high bound and three refreshes");
    ref_totals("held high bound and three refreshes", 16, 128);
  endtask

  // Limits written for the lanes of a refresh or of a rise. Each step reads the registers
  // of its own clock.
  task automatic test_ref_write();
    // the pull-in limit raised with a REFab, then lowered with another
    refresh_only(0, 0, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    write_at(40, T_REF_PULLIN, 1);
    put(320, CMD_REFAB);
    put(480, CMD_REFAB);
    want(480, R_REF_PULLIN, 0, 0, 2, 1, 0, 0, 320);
    write_at(80, T_REF_PULLIN, 0);
    put(640, CMD_REFAB);
    want(640, R_REF_PULLIN, 0, 0, 3, 0, 0, 0, 480);
    run_script("pull-in limit written with a refresh");

    // the postponement limit lowered to the low bound in the clock of its rise
    refresh_only(128, 3, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    write_at(50, T_REF_POSTPONE, 2);
    put(403, CMD_REFAB);
    want(400, R_REF_POSTPONE, 0, 0, 3, 2, 0, 0, 16);
    want(528, R_REF_POSTPONE, 0, 0, 3, 2, 0, 0, 403);
    run_script("postponement limit written at a rise");

    // the pull-in limit raised with two REFab at the floor: neither reaches the new floor,
    // so the low bound falls to -2 without skip and passes the limit only at 528
    refresh_only(128, 1, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    write_at(10, T_REF_PULLIN, 2);
    put(80, CMD_REFAB);
    put(81, CMD_REFAB);
    want(528, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 81);
    put(400, CMD_MRR, 1);
    run_script("pull-in limit written with refreshes at the floor");
    ref_totals("limits written with refreshes", 16, 128);
  endtask

  // Two REFab of rank 0 leave the skid buffer inside a drop span of the rank (as in
  // test_drop_span). They find the rank unknown and leave it so: the REFab after the span
  // starts the rank again, and only the one after it is checked.
  task automatic test_ref_span();
    localparam longint Fill = 20;
    localparam longint Open = Fill + 4 + 9;
    localparam longint Inside = 8 * (Open + 1);
    localparam longint Later = 8 * (Open + 12);
    refresh_only(0, 0, 0);
    apply_reset(4);
    drop_count = 0;
    put(8, CMD_REFAB, 0);
    for (longint ck = Fill * PhasesPerClock; ck < (Fill + 4) * PhasesPerClock; ck++) begin
      put(ck, CMD_PREPB, 1, int'(ck % 8), int'((ck / 8) % 4));
    end
    for (int i = 0; i < 9; i++) put((Fill + 4 + i) * PhasesPerClock, CMD_PREPB, 0, 3, 0);
    put(Inside, CMD_REFAB, 0);
    put(Inside + 2, CMD_REFAB, 0);
    put(Inside + 8, CMD_PREPB, 0, 3, 1);
    put(Inside + 16, CMD_PREPB, 0, 3, 2);
    put(Later, CMD_REFAB, 0);
    put(Later + 8, CMD_REFAB, 0);
    want(Later + 8, R_REF_PULLIN, 0, 0, 1, 0, 0, 0, Later);
    run_script("refreshes inside a drop span", Fill, Open + 3, Open, 2);
    if (drop_count != 11) fail($sformatf("%0d commands dropped, 11 expected", drop_count));
    compare_totals("refreshes inside a drop span");
  endtask

  // A drop of the refreshing rank one CK from its rise, while rank 1 holds the skid buffer
  // full, with the two CK on either side of a multiple of 2^16 at the default base (at
  // 1535 and 1536 with a base of 1000). With `drop_first` the drop
  // falls at 65535 and the rise at 65536, so the rank restarts and nothing is reported.
  // Otherwise the rise at 65535 goes first and passes the limit.
  task automatic test_ref_drop_wrap(bit drop_first, longint base = 65000);
    longint Base = base;
    longint Fill = 58 + Base / 8;
    longint refresh = drop_first ? Base + 24 : Base + 23;
    longint rise;
    longint dropped;
    longint gap = 1;
    void'($value$plusargs("refresh_at=%d", refresh));
    void'($value$plusargs("drop_gap=%d", gap));
    rise = refresh + 512;
    dropped = drop_first ? rise - gap : rise + gap;
    refresh_only(256, 1, 0);
    apply_reset(4);
    drop_count = 0;
    put(refresh, CMD_REFAB, 0);
    for (longint ck = Fill * PhasesPerClock; ck < (Fill + 4) * PhasesPerClock; ck++) begin
      put(ck, CMD_PREPB, 1, int'(ck % 8), int'((ck / 8) % 4));
    end
    put(dropped, CMD_PREPB, 0, 3, 0);
    if (!drop_first) want(rise, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, refresh);
    put(rise + 64, CMD_MRR, 1);
    run_script("drop beside a rise at a 2^16 boundary", Fill, Fill + 10);
    if (drop_count != 1) fail($sformatf("%0d commands dropped, 1 expected", drop_count));
    ref_totals("drop beside a rise at a 2^16 boundary", refresh, 256);
  endtask

  // tREFI written between two rises. The next rise is kept, and the one after it moves on
  // by the new interval.
  task automatic test_ref_interval();
    refresh_only(128, 1, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    write_at(20, T_REFI, 256);
    want(272, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 16);
    put(300, CMD_REFAB);
    put(301, CMD_REFAB);
    want(784, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 301);
    put(600, CMD_MRR, 1);
    run_script("interval written between rises");
    ref_totals("interval written between rises", 16, 256);
  endtask

  // tREFI written to zero after a rise, over the stored next rise at 272, and back to 128.
  // The rise at 272 is void, and the MRR at 600 is the first command to read 128, so the
  // rank rises at 728 and reports there. In the second part rank 0 starts while tREFI is
  // zero and rises first 128 CK after the MRR at 100.
  task automatic test_ref_interval_zero();
    refresh_only(128, 1, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    write_at(20, T_REFI, 0);
    write_at(60, T_REFI, 128);
    put(600, CMD_MRR, 1);
    want(728, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 16);
    put(800, CMD_MRR, 1);
    run_script("interval written to zero and back");
    ref_totals("interval written to zero and back", 600, 128);

    refresh_only(0, 1, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    write_at(10, T_REFI, 128);
    put(100, CMD_MRR, 1);
    want(356, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 16);
    put(400, CMD_MRR, 1);
    run_script("rank started while tREFI is zero");
    ref_totals("rank started while tREFI is zero", 100, 128);
  endtask

  // Limits lowered below a bound. The bounds are counts, so the held high bound stays at 3
  // when REF_POSTPONE goes to 1, and the low bound stays at -2 when REF_PULLIN goes to 0.
  task automatic test_ref_write_bounds();
    refresh_only(128, 3, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    write_at(20, T_REF_POSTPONE, 1);
    want(272, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 16);
    for (int i = 0; i < 5; i++) put(300 + i, CMD_REFAB);
    want(304, R_REF_PULLIN, 0, 0, 1, 0, 0, 0, 303);
    put(320, CMD_MRR, 1);
    run_script("postponement limit lowered below a held high bound");

    refresh_only(128, 1, 2);
    apply_reset(4);
    put(16, CMD_REFAB);
    write_at(10, T_REF_PULLIN, 0);
    want(528, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 16);
    put(400, CMD_MRR, 1);
    run_script("pull-in limit lowered below the low bound");
    ref_totals("limits lowered below the bounds", 16, 128);
  endtask

  // The pull-in report of a REFsb that completes a set, with a bank group field of 5 in
  // every REFsb
  task automatic test_ref_set_location();
    refresh_only(0, 0, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    for (int b = 0; b < 4; b++) put(100 + b, CMD_REFSB, 0, 5, b);
    want(103, R_REF_PULLIN, 5, 3, 1, 0, 0, 0, 16);
    run_script("location of a REFsb set's pull-in report");
    compare_totals("location of a REFsb set's pull-in report");
  endtask

  // Limits written in three clocks running, each with a REFab. The pull-in check of each
  // REFab and the low bound's clamp read the limit of their own clock.
  task automatic test_ref_write_burst();
    refresh_only(0, 0, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    write_at(40, T_REF_PULLIN, 1);
    write_at(41, T_REF_PULLIN, 0);
    write_at(42, T_REF_PULLIN, 2);
    put(320, CMD_REFAB);
    put(328, CMD_REFAB);
    put(336, CMD_REFAB);
    want(328, R_REF_PULLIN, 0, 0, 2, 0, 0, 0, 320);
    want(336, R_REF_PULLIN, 0, 0, 3, 2, 0, 0, 328);
    run_script("pull-in limit written in three clocks running");

    // -2 without skip at 80, then clamped to 0 with skip at 88 under the lowered limit
    refresh_only(128, 1, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    write_at(10, T_REF_PULLIN, 2);
    write_at(11, T_REF_PULLIN, 0);
    put(80, CMD_REFAB);
    put(88, CMD_REFAB);
    want(88, R_REF_PULLIN, 0, 0, 1, 0, 0, 0, 80);
    want(400, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 88);
    put(300, CMD_MRR, 1);
    run_script("pull-in limit raised and lowered over two refreshes");
    ref_totals("limits written in clocks running", 16, 128);
  endtask

  // One bank's ACT, RD, PREpb and ACT, with tRCD written around the RD's tap clock and tRP
  // around the second ACT's, each case from reset. The RD and the ACT are both 50 CK after
  // the command they are checked against, so the limit that applies decides whether they
  // break it. The record and the margin must both take the limits of that clock.
  task automatic limit_case(string where, int base, int written[4], int at[4]);
    localparam longint RdCk = 150;
    localparam longint ActCk = 350;
    localparam int Gap = 50;
    longint rd_tap = RdCk / PhasesPerClock;
    longint act_tap = ActCk / PhasesPerClock;
    pd_timing_t values = team_timing();
    int rcd = base;
    int rp = base;
    values[T_RCD] = 16'(base);
    values[T_RP] = 16'(base);
    set_timing_all(values);
    apply_reset(4);

    put(16, CMD_PREAB);
    put(100, CMD_ACT, 0, 2, 1, 0, 'h2a);
    put(RdCk, CMD_RD, 0, 2, 1);
    put(300, CMD_PREPB, 0, 2, 1);
    put(ActCk, CMD_ACT, 0, 2, 1, 0, 'h2b);

    // limits in force at each checked command
    for (int i = 0; i < 4; i++) begin
      if (at[i] == 99) continue;
      write_at(rd_tap + at[i], T_RCD, written[i]);
      write_at(act_tap + at[i], T_RP, written[i]);
      if (at[i] <= 0) begin
        rcd = written[i];
        rp = written[i];
      end
    end
    if (Gap < rcd) want(RdCk, R_RCD, 2, 1, Gap, rcd);
    if (Gap < rp) want(ActCk, R_RP, 2, 1, Gap, rp);
    // a closed bank's PREpb keeps the script running past the last write
    put(440, CMD_PREPB, 0, 5, 0);
    run_script(where);
    if (script_writes.size() != 0) fail($sformatf("%s: a write was left unapplied", where));

    want_min({where, ", tRCD"}, R_RCD, Gap - rcd, 0, 0, -1);
    want_min({where, ", tRP"}, R_RP, Gap - rp, 0, 0, -1);
    compare_totals(where);
  endtask

  // Three ACT to one bank with RAAMMT written around the third, whose count of 3 breaks a
  // limit of 2 and meets a limit of 3. The first ACT has no reference and is not checked.
  task automatic raa_case(string where, int base, int written, int at);
    localparam longint LastCk = 540;
    longint last_tap = LastCk / PhasesPerClock;
    pd_timing_t values = team_timing();
    int mmt = at <= 0 ? written : base;
    values[T_RAAMMT] = 16'(base);
    set_timing_all(values);
    apply_reset(4);

    put(16, CMD_PREAB);
    put(100, CMD_ACT, 0, 3, 2);
    put(250, CMD_PREPB, 0, 3, 2);
    put(320, CMD_ACT, 0, 3, 2);
    put(470, CMD_PREPB, 0, 3, 2);
    put(LastCk, CMD_ACT, 0, 3, 2);
    write_at(last_tap + at, T_RAAMMT, written);
    if (3 > mmt) want(LastCk, R_RAA_MMT, 3, 2, 3, mmt);
    put(620, CMD_PREPB, 0, 5, 0);
    run_script(where);
    if (script_writes.size() != 0) fail($sformatf("%s: a write was left unapplied", where));

    want_min({where, ", RAAMMT"}, R_RAA_MMT, (base - 2) < (mmt - 3) ? base - 2 : mmt - 3, 0, 0, -1);
    compare_totals(where);
  endtask

  task automatic test_limit_split();
    // one write a clock before, in, or one or two clocks after the checked command's clock
    for (int offset = -1; offset <= 2; offset++) begin
      limit_case($sformatf("limits lowered at %0d", offset), 62, '{40, 0, 0, 0},
                 '{offset, 99, 99, 99});
      limit_case($sformatf("limits raised at %0d", offset), 40, '{62, 0, 0, 0},
                 '{offset, 99, 99, 99});
    end

    // writes in clocks running, the one in the command's clock between two others
    limit_case("limits written in three clocks running", 62, '{40, 56, 40, 0},
               '{-1, 0, 1, 99});
    limit_case("limits written in four clocks running", 40, '{62, 45, 62, 40},
               '{-1, 0, 1, 2});

    // the count rule RAA_MMT the same way
    for (int offset = -1; offset <= 2; offset++) begin
      raa_case($sformatf("RAAMMT raised at %0d", offset), 2, 3, offset);
      raa_case($sformatf("RAAMMT lowered at %0d", offset), 3, 2, offset);
    end
  endtask

  // A drop of rank 0 between its lanes in one clock. Rank 1 holds the skid buffer full, and
  // the releases are timed so that one clock carries REFab 200 and 201, an MRR of rank 1,
  // then REFab 208 and 209, with the dropped PREpb at 203 between the MRR and REFab 208. The
  // REFab at 208 starts the rank again, so 209 pairs with it.
  task automatic test_ref_drop_restart();
    localparam longint Fill = 20;
    refresh_only(0, 0, 0);
    apply_reset(4);
    drop_count = 0;
    put(16, CMD_REFAB, 0);
    for (longint ck = Fill * PhasesPerClock; ck < (Fill + 4) * PhasesPerClock; ck++) begin
      put(ck, CMD_PREPB, 1, int'(ck % 8), int'((ck / 8) % 4));
    end
    put(200, CMD_REFAB, 0);
    put(201, CMD_REFAB, 0);
    put(202, CMD_MRR, 1);
    put(203, CMD_PREPB, 0, 3, 0);
    put(208, CMD_REFAB, 0);
    put(209, CMD_REFAB, 0);
    want(200, R_REF_PULLIN, 0, 0, 1, 0, 0, 0, 16);
    want(201, R_REF_PULLIN, 0, 0, 2, 0, 0, 0, 200);
    want(209, R_REF_PULLIN, 0, 0, 1, 0, 0, 0, 208);
    put(400, CMD_MRR, 1);
    script_caps[24] = 3;
    script_caps[25] = 2;
    script_caps[27] = 2;
    skip_watch_itime = 208;
    skip_watch_before = -1;
    run_script("drop between the refreshes of one clock", Fill, Fill + 7);
    if (drop_count != 1) fail($sformatf("%0d commands dropped, 1 expected", drop_count));
    if (skip_watch_before != 202) begin
      fail($sformatf("REFab 208 left behind CK %0d, not in the clock of REFab 200 to 202",
                     skip_watch_before));
    end
    skip_watch_itime = -1;
    compare_totals("drop between the refreshes of one clock");
  endtask

  // The low bound exactly as far above its floor as the clock's refreshes. Rank 0's two
  // REFab take it to the floor without skip, rank 1's three to the floor with skip, so rank
  // 1 passes the postponement limit one rise later than rank 0.
  task automatic test_ref_clamp_edge();
    refresh_only(128, 2, 2);
    apply_reset(4);
    put(16, CMD_REFAB, 0);
    put(17, CMD_REFAB, 1);
    put(280, CMD_REFAB, 0);
    put(281, CMD_REFAB, 0);
    for (int i = 0; i < 3; i++) put(284 + i, CMD_REFAB, 1);
    want(912, R_REF_POSTPONE, 0, 0, 3, 2, 0, 0, 281);
    want(1041, R_REF_POSTPONE, 0, 0, 3, 2, 0, 1, 286);
    put(900, CMD_MRR, 0);
    run_script("refreshes down to the floor of the low bound");

    // a tREFI below 128 is taken as 128
    refresh_only(5, 0, 0);
    apply_reset(4);
    put(16, CMD_REFAB, 0);
    want(144, R_REF_POSTPONE, 0, 0, 1, 0, 0, 0, 16);
    put(150, CMD_MRR, 1);
    run_script("tREFI of 5");
    ref_totals("refreshes down to the floor of the low bound", 17, 128);
  endtask

  // The low bound at its floor with skip, as in test_ref_held, then a REFab at the CK of the
  // next rise. The REFab counts ahead of the rise, so it is pulled in by two. The rise takes
  // the skip and the REFab keeps the bound at its floor without skip, so the postponement
  // report stays at the fourth rise.
  task automatic test_ref_skip_rise();
    refresh_only(128, 1, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    for (int i = 0; i < 3; i++) put(148 + i, CMD_REFAB);
    put(272, CMD_REFAB);
    want(150, R_REF_PULLIN, 0, 0, 1, 0, 0, 0, 149);
    want(272, R_REF_PULLIN, 0, 0, 2, 0, 0, 0, 150);
    want(528, R_REF_POSTPONE, 0, 0, 2, 1, 0, 0, 272);
    put(400, CMD_MRR, 1);
    run_script("refresh at the rise after a skip");
    ref_totals("refresh at the rise after a skip", 16, 128);
  endtask

  // A REFab still in the checker's pipeline when reset is asserted leaves no event and no
  // state. After the reset the first REFab starts the rank again.
  task automatic test_ref_reset();
    refresh_only(128, 0, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    put(24, CMD_REFAB);
    want(24, R_REF_PULLIN, 0, 0, 1, 0, 0, 0, 16);
    run_script("refreshes before the reset");
    begin
      longint at = (tap_clock + 2) * PhasesPerClock;
      put(at, CMD_REFAB);
      while (script.size() > 0) step();
      run(2);
      // the REFab at 24 and the one in flight, one beyond the limit since the rise at 144
      if (model_events.size() != 2 || longint'(model_events[1].second_itime) != at ||
          model_events[1].rule != R_REF_PULLIN || model_events[1].measured != 1) begin
        fail($sformatf("the model gave %0d events before the reset, the pull-in at 24 and at %0d expected",
                       model_events.size(), at));
      end
    end
    apply_reset(4);
    put(100, CMD_REFAB);
    put(104, CMD_REFAB);
    want(104, R_REF_PULLIN, 0, 0, 1, 0, 0, 0, 100);
    want(356, R_REF_POSTPONE, 0, 0, 1, 0, 0, 0, 104);
    put(200, CMD_MRR, 1);
    run_script("refreshes after the reset");
    ref_totals("refresh across a reset in flight", 100, 128);
  endtask

  // The postponement report at the 257th rise after the only REFab, 2^24 CK and more
  // later. The record keeps the REFab's own time.
  task automatic test_ref_horizon();
    localparam longint Interval = 65535;
    localparam longint Report = 16 + 257 * Interval;
    refresh_only(int'(Interval), 256, 0);
    apply_reset(4);
    put(16, CMD_REFAB);
    want(Report, R_REF_POSTPONE, 0, 0, 257, 256, 0, 0, 16);
    put(Report + 40, CMD_MRR, 1);
    run_script("postponement past the horizon");
    foreach (model_events[k]) begin
      if (model_events[k].first_ts != 16 || model_events[k].second_ts != Report) begin
        fail($sformatf("postponement record times %s", viol_text(model_events[k])));
      end
    end
    compare_totals("postponement past the horizon");
  endtask

  task automatic test_margins();
    apply_reset(4);
    use_sched = 1;
    run(3000);
    compare_totals("margins before a clear");
    // no pair may be in flight when the minimum is cleared
    use_sched = 0;
    for (int r = 0; r < NumRules; r += 3) clear_request[r] = 1'b1;
    step();
    drain();
    use_sched = 1;
    compare_totals("margins just after a clear");
    run(2000);
    compare_totals("margins after a clear");

    // disabled rules are neither checked nor counted; the mask only filters the sample
    set_rule_enable(64'h7FF_FFFF_FFFF & ~((64'd1 << R_RCD) | (64'd1 << R_CCD_S) |
                                          (64'd1 << R_ILL_ACT_OPEN)));
    set_margin_mask((64'd1 << R_RCD) | (64'd1 << R_CCD_L) | (64'd1 << R_RRD_S) |
                    (64'd1 << R_RAS));
    run(100);
    directed(R_RCD, 1, "disabled rule", 0, 0);
    directed(R_ILL_ACT_OPEN, 1, "disabled rule", 0, 0);
    directed(R_RAS, 1, "enabled rule, masked in");
    run(3000);
    compare_totals("rule enable and margin mask");
    set_rule_enable('1);
    set_margin_mask('1);
  endtask

  task automatic test_random_init();
    // no traffic before the first reset; the checker starts from whatever state it has
    apply_reset(1);
    use_sched = 1;
    for (int round = 0; round < 3; round++) begin
      run(2000);
      for (int k = 0; k < 4; k++) begin
        directed(sched.below(NumRules - R_RFC) + R_RFC, 1, "random initial state");
        run(30);
      end
    end
    check_sched("random initial state");
    compare_totals("random initial state");
  endtask

  task automatic finish_test();
    $display("events: checker %0d, model %0d; skipped checks %0d", dut_events, model_event_total,
             ref_skipped_total);
    if (lane_latency >= 0) begin
      $display("violation event %0d clocks after lanes_i, %0d after the sampling edge",
               lane_latency, lane_latency + 2);
    end
    if (sample_latency >= 0) $display("margin sample %0d clocks after lanes_i", sample_latency);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $error("%s failed", test_name);
    end
    $finish;
  endtask

  initial begin
    longint commands;
    if (!$value$plusargs("test=%s", test_name)) test_name = "soak";
    // the simulator's seed drives the scheduler's own generator
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    if (!$value$plusargs("count_latency=%d", count_latency)) count_latency = -1;
    if (!$value$plusargs("max_prints=%d", max_prints)) max_prints = 40;
    show_refresh = $test$plusargs("show_refresh");
    model = pdtm_new(NumSubch, Cfg.NumRanks, Cfg.NumBankGroups, Cfg.NumBanksPerGroup,
                     Cfg.TsWidth);
    if (model < 0) $fatal(1, "model not created");
    errors = 0;
    error_prints = 0;
    cycle = 0;
    tap_clock = 0;
    offset = 0;
    release_cap = NumLanes;
    first_count_cycle = -1;
    lane_latency = -1;
    time_latency = -1;
    sample_latency = -1;
    output_delay = -1;
    watching = 0;
    skip_watch_itime = -1;
    skip_watch_mask = 0;
    skip_watch_before = -1;
    rise_watch = -1;
    rise_lag = -1;
    use_sched = 0;
    in_reset = 1;
    release_reset = 0;
    clear_request = '0;
    load_request = 0;
    load_held = 0;
    load_at = 0;
    stamp_at = 0;
    lanes = '0;
    drop = '0;
    released = '0;
    load_seen = 0;
    load_itime = '0;
    stamp_ts = '0;
    min_clear = '0;
    set_enable(1);
    enable = 1'b1;
    set_rule_enable('1);
    set_margin_mask('1);
    set_timing_all(team_timing());
    sched = new(Cfg, team_timing(), seed);
    clear_totals();
    bench_started = 1;
    $display("test %s, seed %0d, %0d subchannels, %0d ranks, %0d x %0d banks", test_name, seed,
             NumSubch, Cfg.NumRanks, Cfg.NumBankGroups, Cfg.NumBanksPerGroup);

    case (test_name)
      "rules_exact": begin
        apply_reset(4);
        use_sched = 1;
        test_rules(0);
      end
      "rules_miss": begin
        apply_reset(4);
        use_sched = 1;
        test_rules(1);
      end
      "same_bank": test_same_bank();
      "multibank": test_multibank();
      "refresh_limit": test_refresh(0);
      "postpone_margin": test_postpone_margin();
      "limit_write": test_limit_write();
      "horizon": test_horizon();
      "reset_refresh": test_reset_refresh();
      "post_order": test_post_order();
      "stale_open": test_stale_open();
      "refresh_bounds": test_refresh_bounds();
      "refresh_skid": test_refresh(1);
      "reset_mid": test_reset_mid();
      "enable_mid": test_enable_mid();
      "straddle": test_straddle();
      "straddle_backlog": test_straddle_backlog(0);
      "straddle_postpone": test_straddle_backlog(1);
      "load_backlog": test_load_backlog();
      "skid_drop": test_skid_drop();
      "drop_lane": test_held_drops(1, 0);
      "drop_overflow": test_held_drops(9, 1);
      "drop_overflow_all": test_held_drops(9, 0);
      "drop_overflow_late": test_held_drops(9, 1, 12);
      "drop_span": test_drop_span();
      "drop_rise": test_drop_rise(0);
      "drop_rise_ranks": test_drop_rise(1);
      "drop_at_rise": test_drop_rise(0, 1);
      "margins": test_margins();
      "random_init": test_random_init();
      "stale_refs": test_stale_refs();
      "ref_lanes": test_ref_lanes();
      "ref_mix": test_ref_mix();
      "ref_limit_lanes": test_ref_limit_lanes();
      "ref_set_rise": test_ref_set_rise();
      "ref_held": test_ref_held();
      "ref_skip_rise": test_ref_skip_rise();
      "ref_write": test_ref_write();
      "ref_span": test_ref_span();
      "ref_drop_wrap": test_ref_drop_wrap(0);
      "ref_drop_wrap_first": test_ref_drop_wrap(1);
      "ref_drop_before": test_ref_drop_wrap(1, 1000);
      "ref_interval": test_ref_interval();
      "ref_clamp_edge": test_ref_clamp_edge();
      "ref_write_burst": test_ref_write_burst();
      "limit_split": test_limit_split();
      "ref_drop_restart": test_ref_drop_restart();
      "ref_write_bounds": test_ref_write_bounds();
      "ref_set_location": test_ref_set_location();
      "ref_interval_zero": test_ref_interval_zero();
      "ref_reset": test_ref_reset();
      "ref_horizon": test_ref_horizon();
      "soak": begin
        if (!$value$plusargs("commands=%d", commands)) commands = 20000;
        sched.slack_percent = 0;
        apply_reset(4);
        use_sched = 1;
        test_soak(commands, 0);
      end
      "soak_slack": begin
        if (!$value$plusargs("commands=%d", commands)) commands = 20000;
        apply_reset(4);
        use_sched = 1;
        test_soak(commands, 0);
      end
      default: fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
