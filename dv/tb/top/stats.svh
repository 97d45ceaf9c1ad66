  // statistics against the hot-row, top-k and timing models

  import "DPI-C" function chandle pd_dpi_hotrow_new(input int entries);
  import "DPI-C" function void pd_dpi_hotrow_clear(input chandle hot_table);
  import "DPI-C" function int pd_dpi_hotrow_act(input chandle hot_table, input int key);
  import "DPI-C" function int pd_dpi_hotrow_get(input chandle hot_table, input int index, output int key,
                                                output int count, output int error);
  import "DPI-C" function chandle pd_dpi_topk_new(input int k, input int victim_depth);
  import "DPI-C" function void pd_dpi_topk_clear(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_clock(input chandle buffer, input int valid, input longint value,
                                                input longint unsigned tag, input int freeze, input int clear);
  import "DPI-C" function int pd_dpi_topk_ready(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_inexact(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_count(input chandle buffer);
  import "DPI-C" function void pd_dpi_topk_get(input chandle buffer, input int index, output longint value,
                                               output longint unsigned tag);
  import "DPI-C" function int pd_dpi_topk_exact_count(input chandle buffer);
  import "DPI-C" function void pd_dpi_topk_exact_get(input chandle buffer, input int index, output longint value,
                                                     output longint unsigned tag);

  localparam logic [15:0] StatsBase = 16'h3000;
  localparam int StatsCmd = 'h000;
  localparam int StatsStatus = 'h004;
  localparam int StatsWindow = 'h008;
  localparam int StatsWindowCount = 'h00C;
  localparam int StatsDumpSkips = 'h010;
  localparam int StatsMarginBusy = 'h014;
  localparam int StatsMarginMissed = 'h018;
  localparam int StatsHotrowBusy = 'h01C;
  localparam int StatsMarginFill = 'h020;
  localparam int StatsHotrowFill = 'h024;
  localparam int StatsActDrops0 = 'h040;
  localparam int StatsMarginTopk = 'h400;
  localparam int StatsHotrowTopk = 'h600;
  localparam int KindHotrow = 'h16;
  localparam int KindTopk = 'h17;
  localparam int CountHotrows = 34;
  localparam int CountTopks = 35;
  localparam int IrqWindow = 4;
  localparam int TopK = int'(Cfg.TopK);
  localparam int HotEntries = 64;
  localparam int ActQueueDepth = 8;
  // the lane-to-queue latency is not specified, so every tap-to-queue delay in this range is tried
  localparam int ArrivalMin = 2;
  localparam int ArrivalMax = 10;
  localparam longint unsigned CountLimit = 64'hFF_FFFF;

  typedef struct {
    longint unsigned tap_clock;
    int subch;
    int key;
  } stats_act_t;

  typedef struct {
    int subch;
    int index;
    int key;
    int count;
    bit inexact;
  } hot_entry_t;

  typedef struct {
    longint value;
    longint unsigned tag;
  } topk_pair_t;

  typedef struct {
    longint unsigned first_clock;
    longint unsigned last_clock;
    hot_entry_t entries[$];
    topk_pair_t report[$];
    int fill;
    bit inexact;
  } hot_dump_t;

  typedef struct {
    topk_pair_t report[$];
    int fill;
    bit inexact;
  } margin_report_t;

  bit stats_log_on;
  stats_act_t stats_acts [$];
  longint unsigned stats_start;
  longint unsigned stats_window;
  int stats_max_acts;
  int stats_hot_percent;
  int stats_pool;
  int stats_hammer_percent;
  int stats_hammer_key [NumSubch];
  int stats_burst_subch;
  int stats_best_arrival;
  chandle stats_topk_model;
  chandle stats_table;
  int stats_tm = -1;
  bit stats_margin_on;
  topk_pair_t stats_samples [$];
  longint unsigned stats_sample_clock [$];

  function automatic int stats_key(int rank, int group, int bank, int row);
    return (rank << 23) | (group << 20) | (bank << 18) | (row & 'h3FFFF);
  endfunction

  // a key from a pool index, spread over every rank, bank group and bank of the build
  function automatic int stats_pool_key(int subch, int index);
    int banks;
    int flat;
    banks = int'(Cfg.NumRanks * Cfg.NumBankGroups * Cfg.NumBanksPerGroup);
    flat = (index * 7 + subch * 3) % banks;
    return stats_key(flat / int'(Cfg.NumBankGroups * Cfg.NumBanksPerGroup),
                     (flat / int'(Cfg.NumBanksPerGroup)) % int'(Cfg.NumBankGroups), flat % int'(Cfg.NumBanksPerGroup),
                     'h100 + 17 * index + subch);
  endfunction

  function automatic int stats_pick_key(int subch);
    if (stats_hammer_percent > 0 && $urandom_range(99) < stats_hammer_percent) return stats_hammer_key[subch];
    if ($urandom_range(99) < stats_hot_percent) return stats_pool_key(subch, $urandom_range(5));
    return stats_pool_key(subch, $urandom_range(stats_pool - 1));
  endfunction

  // up to four ACTs a clock on each subchannel, at even phases so the second CK of each stays empty
  function automatic bundle_t stats_bundle();
    bundle_t bundle;
    bundle = '0;
    for (int s = 0; s < NumSubch; s++) begin
      int count;
      count = (s == stats_burst_subch) ? 4 : $urandom_range(stats_max_acts);
      for (int i = 0; i < count; i++) begin
        int key;
        key = stats_pick_key(s);
        bundle[s][2*i] = '0;
        bundle[s][2*i].valid = 1'b1;
        bundle[s][2*i].cmd = pd_cmd_e'(CmdAct);
        bundle[s][2*i].rank = pd_rank_t'(key >> 23);
        bundle[s][2*i].bg = pd_bg_t'((key >> 20) & 7);
        bundle[s][2*i].bank = pd_bank_t'((key >> 18) & 3);
        bundle[s][2*i].addr = pd_addr_t'(key & 'h3FFFF);
      end
    end
    return bundle;
  endfunction

  task automatic stats_traffic(input int clocks);
    repeat (clocks) begin
      @(negedge clk);
      bundle_queue.push_back(stats_bundle());
    end
    @(negedge clk);
  endtask

  task automatic stats_traffic_until(input longint unsigned last_clock);
    while (cycle < last_clock) begin
      @(negedge clk);
      bundle_queue.push_back(stats_bundle());
    end
  endtask

  // the ACTs of stats_bundle topped up with one-CK commands to five a clock, which the record lanes take at once
  function automatic bundle_t stats_fill_bundle();
    bundle_t bundle;
    bundle = stats_bundle();
    for (int s = 0; s < NumSubch; s++) begin
      int p;
      int count;
      p = 0;
      count = 0;
      while (p < 8 && bundle[s][p].valid) begin
        p += 2;
        count++;
      end
      while (count < 5 && p < 8) begin
        bundle[s][p] = make_slot(random_one_ck());
        p++;
        count++;
      end
    end
    return bundle;
  endfunction

  // every ACT at the tap, and the timing model's margin sample of each clock
  always @(posedge clk) begin
    if (rst_ni && stats_log_on) begin
      for (int s = 0; s < NumSubch; s++) begin
        for (int p = 0; p < 8; p++) begin
          if (tap[s][p].valid && int'(tap[s][p].cmd) == CmdAct) begin
            stats_acts.push_back('{tap_clock: cycle, subch: s,
                                   key: stats_key(int'(tap[s][p].rank), int'(tap[s][p].bg), int'(tap[s][p].bank),
                                                  int'(tap[s][p].addr))});
          end
        end
      end
    end
    if (rst_ni && stats_tm >= 0) stats_margin_clock();
  end

  function automatic void stats_margin_clock();
    longint unsigned base;
    int margin;
    int rule;
    int subch;
    int rank;
    int group;
    int bank;
    int ties;
    longint ts;
    base = 8 * cycle;
    tm_feed_clock(stats_tm, base);
    if (pd_checker_model_pkg::pdtm_margin_sample(stats_tm, margin, rule, subch, rank, group, bank, ts, ties) != 0 &&
        stats_margin_on) begin
      stats_samples.push_back('{value: longint'(margin),
                                tag: longint'((rule << 12) | (subch << 9) | (rank << 5) | (group << 2) | bank)});
      stats_sample_clock.push_back(cycle);
    end
  endfunction

  task automatic stats_write(input int address, input logic [31:0] value);
    apb_write(StatsBase + 16'(address), value);
  endtask

  task automatic stats_read(input int address, output logic [31:0] value);
    apb_read(StatsBase + 16'(address), value);
  endtask

  task automatic stats_expect(input int address, input logic [31:0] expected, input string name);
    expect_reg(StatsBase + 16'(address), expected, '1, name);
  endtask

  // capture with the statistics on; the first window starts in the clock after the CTRL write
  task automatic stats_begin(input logic [31:0] ctrl, input int window);
    stats_acts.delete();
    stats_samples.delete();
    stats_sample_clock.delete();
    stats_burst_subch = -1;
    stats_window = longint'(window);
    stats_write(StatsWindow, 32'(window));
    stats_expect(StatsWindow, 32'(window), "WINDOW");
    for (int s = 0; s < 8; s++) stats_write(StatsActDrops0 + 4 * s, 32'h0);
    stats_write(StatsDumpSkips, 32'h0);
    stats_write(StatsMarginMissed, 32'h0);
    stats_write(StatsMarginBusy, 32'h0);
    stats_write(StatsHotrowBusy, 32'h0);
    stats_log_on = 1'b1;
    begin_capture(ctrl | (32'h1 << CtrlStats));
    stats_start = apb_done_cycle + 1;
  endtask

  function automatic longint unsigned stats_closes(longint unsigned now);
    return (now + 1 > stats_start) ? (now + 1 - stats_start) / stats_window : 0;
  endfunction

  // waits until the clock after the close of window n and the dump's worst case
  task automatic stats_wait_close(input longint unsigned window_index, input int extra);
    while (cycle < stats_start + (window_index + 1) * stats_window + longint'(extra)) @(posedge clk);
  endtask

  function automatic void stats_new_dump(output hot_dump_t dump, input longint unsigned first_clock);
    dump.first_clock = first_clock;
    dump.last_clock = first_clock;
    dump.entries.delete();
    dump.report.delete();
    dump.fill = 0;
    dump.inexact = 1'b0;
  endfunction

  // hot-row and top-k records of the monitored trace, cut into dumps and margin reports
  task automatic stats_collect(output hot_dump_t dumps[$], output margin_report_t margins[$]);
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    bit in_dump;
    bit in_margin;
    hot_dump_t dump;
    margin_report_t margin;
    dumps.delete();
    margins.delete();
    in_dump = 1'b0;
    in_margin = 1'b0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindHotrow) begin
        hot_entry_t entry;
        if (!in_dump || dump.report.size() > 0) begin
          if (in_dump) dumps.push_back(dump);
          stats_new_dump(dump, field_c / 8);
          in_dump = 1'b1;
        end
        entry.subch = subch;
        entry.index = int'(field_a[7:0]);
        entry.inexact = field_a[8];
        entry.key = stats_key(int'(field_a[23:16]), int'(field_a[31:24]), int'(field_a[39:32]), int'(field_b[17:0]));
        entry.count = int'(field_b[63:32]);
        dump.entries.push_back(entry);
        dump.last_clock = field_c / 8;
      end else if (kind == KindTopk && field_a[0]) begin
        if (!in_dump || (dump.report.size() > 0 && field_a[15:8] == 0)) begin
          if (in_dump) dumps.push_back(dump);
          stats_new_dump(dump, field_c / 8);
          in_dump = 1'b1;
        end
        check(field_a[15:8] == 8'(dump.report.size()),
              $sformatf("hot-row top-k record at position %0d, expected %0d", field_a[15:8], dump.report.size()));
        dump.fill = int'(field_a[23:16]);
        dump.inexact = field_a[1];
        dump.report.push_back('{value: longint'(field_b), tag: field_a[63:32]});
        dump.last_clock = field_c / 8;
      end else if (kind == KindTopk) begin
        if (!in_margin || field_a[15:8] == 0) begin
          if (in_margin) margins.push_back(margin);
          margin.report.delete();
          margin.fill = 0;
          margin.inexact = 1'b0;
          in_margin = 1'b1;
        end
        check(field_a[15:8] == 8'(margin.report.size()),
              $sformatf("margin top-k record at position %0d, expected %0d", field_a[15:8], margin.report.size()));
        margin.fill = int'(field_a[23:16]);
        margin.inexact = field_a[1];
        margin.report.push_back('{value: longint'(field_b), tag: field_a[63:32]});
      end
    end
    if (in_dump) dumps.push_back(dump);
    if (in_margin) margins.push_back(margin);
    foreach (dumps[d]) begin
      check(dumps[d].report.size() == dumps[d].fill,
            $sformatf("dump %0d: %0d hot-row top-k records for a report of %0d", d, dumps[d].report.size(),
                      dumps[d].fill));
    end
  endtask

  // the model's top-k of a pair stream taken one pair a clock and then frozen; returns the exact top-k
  function automatic void stats_exact_topk(input topk_pair_t pairs[$], output topk_pair_t exact[$],
                                           output bit inexact);
    int guard;
    if (stats_topk_model == null) stats_topk_model = pd_dpi_topk_new(TopK, int'(Cfg.VictimDepth));
    pd_dpi_topk_clear(stats_topk_model);
    foreach (pairs[i]) void'(pd_dpi_topk_clock(stats_topk_model, 1, pairs[i].value, pairs[i].tag, 0, 0));
    void'(pd_dpi_topk_clock(stats_topk_model, 0, 0, 0, 1, 0));
    guard = 0;
    while (pd_dpi_topk_ready(stats_topk_model) == 0 && guard < 1000) begin
      void'(pd_dpi_topk_clock(stats_topk_model, 0, 0, 0, 0, 0));
      guard++;
    end
    inexact = pd_dpi_topk_inexact(stats_topk_model) != 0;
    exact.delete();
    for (int i = 0; i < pd_dpi_topk_exact_count(stats_topk_model); i++) begin
      topk_pair_t pair;
      pd_dpi_topk_exact_get(stats_topk_model, i, pair.value, pair.tag);
      exact.push_back(pair);
    end
    // the ordered buffer's own report must agree with the exact list while nothing is busy
    if (!inexact) begin
      check(pd_dpi_topk_count(stats_topk_model) == exact.size(), "top-k model: report and exact list differ in size");
    end
  endfunction

  function automatic bit stats_report_equal(topk_pair_t report[$], topk_pair_t exact[$], string what);
    if (report.size() != exact.size()) begin
      check(1'b0, $sformatf("%s: %0d entries, model's exact top-k %0d", what, report.size(), exact.size()));
      return 1'b0;
    end
    foreach (report[i]) begin
      if (report[i].value != exact[i].value || report[i].tag != exact[i].tag) begin
        check(1'b0, $sformatf("%s: entry %0d value %0d tag 0x%0h, model %0d tag 0x%0h", what, i, report[i].value,
                              report[i].tag, exact[i].value, exact[i].tag));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // expected dump of every closed window for one tap-to-queue delay; refusals do not depend on it
  function automatic void stats_model_windows(input int arrival, input int windows, output hot_entry_t expected[][$],
                                              output longint unsigned refused[NumSubch], output bit inexact[][NumSubch]);
    expected = new[windows];
    inexact = new[windows];
    for (int w = 0; w < windows; w++) begin
      for (int s = 0; s < NumSubch; s++) inexact[w][s] = 1'b0;
    end
    if (stats_table == null) stats_table = pd_dpi_hotrow_new(HotEntries);
    for (int s = 0; s < NumSubch; s++) begin
      int queue_keys [$];
      int next;
      int table_window;
      longint unsigned clock;
      stats_act_t acts [$];
      acts = stats_acts.find(item) with (item.subch == s);
      refused[s] = 0;
      next = 0;
      table_window = -1;
      clock = (acts.size() > 0) ? acts[0].tap_clock + longint'(arrival) : 0;
      while (next < acts.size() || queue_keys.size() > 0) begin
        int held;
        int taken;
        int accepted;
        held = queue_keys.size();
        taken = (held < 2) ? held : 2;
        for (int i = 0; i < taken; i++) begin
          int key;
          longint w;
          key = queue_keys.pop_front();
          w = (clock >= stats_start) ? longint'((clock - stats_start) / stats_window) : -1;
          if (w >= 0 && w < windows) begin
            if (w != table_window) begin
              if (table_window >= 0) stats_table_dump(s, table_window, expected);
              pd_dpi_hotrow_clear(stats_table);
              table_window = int'(w);
            end
            void'(pd_dpi_hotrow_act(stats_table, key));
          end
        end
        accepted = 0;
        while (next < acts.size() && acts[next].tap_clock + longint'(arrival) == clock) begin
          if (held + accepted >= ActQueueDepth) begin
            longint w;
            refused[s]++;
            w = (clock >= stats_start) ? longint'((clock - stats_start) / stats_window) : -1;
            if (w >= 0 && w < windows) inexact[w][s] = 1'b1;
          end else begin
            queue_keys.push_back(acts[next].key);
            accepted++;
          end
          next++;
        end
        clock++;
        if (queue_keys.size() == 0 && next < acts.size()) clock = acts[next].tap_clock + longint'(arrival);
      end
      if (table_window >= 0) stats_table_dump(s, table_window, expected);
    end
  endfunction

  function automatic void stats_table_dump(input int subch, input int window, inout hot_entry_t expected[][$]);
    for (int i = 0; i < HotEntries; i++) begin
      int key;
      int count;
      int error;
      if (pd_dpi_hotrow_get(stats_table, i, key, count, error) != 0 && count > 0) begin
        expected[window].push_back('{subch: subch, index: i, key: key, count: count, inexact: 1'b0});
      end
    end
  endfunction

  function automatic int stats_dump_mismatches(hot_entry_t got[$], hot_entry_t expected[$], bit inexact[NumSubch],
                                               bit report, string what);
    int errors_found;
    errors_found = 0;
    for (int i = 0; i < got.size() || i < expected.size(); i++) begin
      string text;
      text = "";
      if (i >= got.size()) begin
        text = $sformatf("missing subchannel %0d entry %0d key 0x%07h count %0d", expected[i].subch, expected[i].index,
                         expected[i].key, expected[i].count);
      end else if (i >= expected.size()) begin
        text = $sformatf("extra subchannel %0d entry %0d key 0x%07h count %0d", got[i].subch, got[i].index,
                         got[i].key, got[i].count);
      end else if (got[i].subch != expected[i].subch || got[i].index != expected[i].index ||
                   got[i].key != expected[i].key || got[i].count != expected[i].count ||
                   got[i].inexact != inexact[expected[i].subch]) begin
        text = $sformatf("subchannel %0d entry %0d key 0x%07h count %0d inexact %0d, model subchannel %0d entry %0d key 0x%07h count %0d inexact %0d",
                         got[i].subch, got[i].index, got[i].key, got[i].count, got[i].inexact, expected[i].subch,
                         expected[i].index, expected[i].key, expected[i].count, inexact[expected[i].subch]);
      end
      if (text != "") begin
        errors_found++;
        if (report && errors_found <= 8) check(1'b0, {what, ": ", text});
      end
    end
    if (report && errors_found > 0) check(1'b0, $sformatf("%s: %0d hot-row records differ from the model", what,
                                                        errors_found));
    return errors_found;
  endfunction

  // every dump of the trace against the hot-row model and its top-k report against the exact top-k
  task automatic stats_check_dumps(input hot_dump_t dumps[$], input int windows, input bit skipped[],
                                   output hot_dump_t last_dump);
    hot_entry_t expected [][$];
    bit inexact [][NumSubch];
    longint unsigned refused [NumSubch];
    int best;
    int best_errors;
    int dumped_windows [$];
    for (int w = 0; w < windows; w++) begin
      if (!skipped[w]) dumped_windows.push_back(w);
    end
    best = -1;
    best_errors = 1 << 30;
    for (int arrival = ArrivalMin; arrival <= ArrivalMax; arrival++) begin
      int total;
      int d;
      stats_model_windows(arrival, windows, expected, refused, inexact);
      total = 0;
      d = 0;
      foreach (dumped_windows[i]) begin
        int w;
        hot_entry_t got [$];
        w = dumped_windows[i];
        if (expected[w].size() == 0) continue;
        if (d < dumps.size()) got = dumps[d].entries;
        total += stats_dump_mismatches(got, expected[w], inexact[w], 1'b0, "");
        d++;
      end
      if (d != dumps.size()) total += 1000;
      if (total < best_errors) begin
        best_errors = total;
        best = arrival;
      end
    end
    stats_best_arrival = best;
    stats_model_windows(best, windows, expected, refused, inexact);
    $display("statistics: %0d windows closed, %0d dumps in the trace, tap-to-queue delay %0d clocks fits best with %0d differences",
             windows, dumps.size(), best, best_errors);
    begin
      int d;
      d = 0;
      foreach (dumped_windows[i]) begin
        int w;
        hot_entry_t got [$];
        topk_pair_t pairs [$];
        topk_pair_t exact [$];
        bit model_inexact;
        w = dumped_windows[i];
        if (expected[w].size() == 0) continue;
        if (d >= dumps.size()) begin
          check(1'b0, $sformatf("window %0d: no dump in the trace, the model has %0d entries", w, expected[w].size()));
          continue;
        end
        void'(stats_dump_mismatches(dumps[d].entries, expected[w], inexact[w], 1'b1, $sformatf("window %0d dump", w)));
        check(dumps[d].first_clock > stats_start + (longint'(w) + 1) * stats_window - 1,
              $sformatf("window %0d: dump starts in clock %0d, before the close", w, dumps[d].first_clock));
        foreach (dumps[d].entries[e]) begin
          hot_entry_t entry;
          entry = dumps[d].entries[e];
          pairs.push_back('{value: longint'(CountLimit) - longint'(entry.count),
                            tag: (longint'(entry.subch) << 27) | longint'(entry.key)});
        end
        stats_exact_topk(pairs, exact, model_inexact);
        foreach (exact[i]) exact[i].value = longint'(CountLimit) - exact[i].value;
        check(dumps[d].inexact == model_inexact,
              $sformatf("window %0d: hot-row report inexact %0d, model %0d", w, dumps[d].inexact, model_inexact));
        if (!dumps[d].inexact) void'(stats_report_equal(dumps[d].report, exact, $sformatf("window %0d hot-row top-k", w)));
        last_dump = dumps[d];
        d++;
      end
      check(d == dumps.size(), $sformatf("%0d dumps in the trace, %0d expected", dumps.size(), d));
    end
    for (int s = 0; s < NumSubch; s++) begin
      expect_reg(StatsBase + 16'(StatsActDrops0 + 4 * s), 32'(refused[s]), '1,
                 $sformatf("ACT_DROPS%0d against the queue model", s));
    end
    for (int s = NumSubch; s < 8; s++) stats_expect(StatsActDrops0 + 4 * s, 32'h0, $sformatf("ACT_DROPS%0d", s));
  endtask

  // the hot-row report registers against the last dump's report records
  task automatic stats_check_hotrow_registers(input hot_dump_t last_dump);
    logic [31:0] value;
    stats_read(StatsStatus, value);
    check(value[3], $sformatf("STATS_STATUS 0x%08h: hot-row report not ready after the last dump", value));
    check(value[4] == last_dump.inexact, $sformatf("STATS_STATUS 0x%08h: hot-row inexact differs from the records",
                                                   value));
    check(!value[5], $sformatf("STATS_STATUS 0x%08h: a dump is still in progress", value));
    stats_expect(StatsHotrowFill, 32'(last_dump.report.size()), "HOTROW_FILL");
    // with k = 64 the entry after the last lies outside HOTROW_TOPK
    for (int n = 0; n < TopK + ((TopK < 64) ? 1 : 0); n++) begin
      logic [31:0] count;
      logic [31:0] tag;
      stats_read(StatsHotrowTopk + 8 * n, count);
      stats_read(StatsHotrowTopk + 8 * n + 4, tag);
      if (n < last_dump.report.size()) begin
        check(count == 32'(last_dump.report[n].value) && tag == 32'(last_dump.report[n].tag),
              $sformatf("HOTROW_TOPK%0d reads %0d tag 0x%08h, record %0d tag 0x%08h", n, count, tag,
                        last_dump.report[n].value, last_dump.report[n].tag));
      end else begin
        check(count == 0 && tag == 0, $sformatf("HOTROW_TOPK%0d above the fill reads %0d tag 0x%08h", n, count, tag));
      end
    end
  endtask

  // HOTROW_TOPK against the exact top-k of the model's last dumped window, which holds without trace records
  task automatic stats_check_hotrow_model(input int windows, input bit skipped[]);
    topk_pair_t report [$];
    logic [31:0] fill;
    int last;
    int matched;
    int matched_low;
    last = -1;
    matched_low = -1;
    for (int w = 0; w < windows; w++) begin
      if (!skipped[w]) last = w;
    end
    stats_read(StatsHotrowFill, fill);
    for (int n = 0; n < int'(fill) && n < TopK; n++) begin
      logic [31:0] count;
      logic [31:0] tag;
      stats_read(StatsHotrowTopk + 8 * n, count);
      stats_read(StatsHotrowTopk + 8 * n + 4, tag);
      report.push_back('{value: longint'(count), tag: longint'(tag)});
    end
    matched = -1;
    for (int arrival = ArrivalMax; arrival >= ArrivalMin && last >= 0; arrival--) begin
      hot_entry_t expected [][$];
      bit inexact [][NumSubch];
      longint unsigned refused [NumSubch];
      topk_pair_t pairs [$];
      topk_pair_t exact [$];
      bit model_inexact;
      bit same;
      stats_model_windows(arrival, windows, expected, refused, inexact);
      foreach (expected[last][e]) begin
        pairs.push_back('{value: longint'(CountLimit) - longint'(expected[last][e].count),
                          tag: (longint'(expected[last][e].subch) << 27) | longint'(expected[last][e].key)});
      end
      stats_exact_topk(pairs, exact, model_inexact);
      same = exact.size() == report.size();
      foreach (exact[i]) begin
        if (same && (report[i].value != longint'(CountLimit) - exact[i].value || report[i].tag != exact[i].tag)) same = 0;
      end
      if (same) matched = arrival;
      if (!same && exact.size() == report.size() && matched_low < 0) begin
        bit low_same;
        low_same = 1'b1;
        foreach (exact[i]) begin
          if (report[i].value[23:0] != 24'(longint'(CountLimit) - exact[i].value) || report[i].tag != exact[i].tag) begin
            low_same = 1'b0;
          end
        end
        if (low_same) matched_low = arrival;
      end
      if (arrival == ArrivalMin && matched < 0) begin
        if (matched_low >= 0) begin
          $display("statistics: HOTROW_TOPK tags and count bits 23:0 equal the model at tap-to-queue delay %0d, bits 31:24 differ",
                   matched_low);
        end
        check(1'b0, $sformatf("HOTROW_TOPK (%0d entries) matches the model's exact top-k of window %0d for no tap-to-queue delay from %0d to %0d (model %0d entries at delay %0d)",
                              report.size(), last, ArrivalMin, ArrivalMax, exact.size(), arrival));
        foreach (report[i]) begin
          if (i < exact.size() && i < 4) begin
            $display("  entry %0d: register count %0d tag 0x%08h, model count %0d tag 0x%08h", i, report[i].value,
                     report[i].tag, longint'(CountLimit) - exact[i].value, exact[i].tag);
          end
        end
      end
    end
    if (matched >= 0) begin
      $display("statistics: HOTROW_TOPK of window %0d equals the model's exact top-k (%0d entries) at tap-to-queue delay %0d",
               last, report.size(), matched);
    end
  endtask

  task automatic stats_setup_traffic(input int max_acts, input int hot_percent, input int pool);
    stats_max_acts = max_acts;
    stats_hot_percent = hot_percent;
    stats_pool = pool;
    stats_hammer_percent = 0;
    stats_burst_subch = -1;
    traffic = TrafficIdle;
    skid_limit = 0;
  endtask

  // register reset values and the edges of the window
  task automatic stats_check_reset_registers();
    logic [31:0] value;
    bit slverr;
    stats_expect(StatsWindow, 32'd65536, "WINDOW reset value");
    stats_write(StatsWindow, 32'd5);
    stats_expect(StatsWindow, 32'd1024, "WINDOW after a write below 1,024");
    stats_write(StatsWindow, 32'hFFFF_FFFF);
    stats_expect(StatsWindow, 32'h003F_FFFF, "WINDOW keeps 22 bits");
    stats_expect(StatsStatus, 32'h0, "STATS_STATUS reset value");
    stats_expect(StatsWindowCount, 32'h0, "WINDOW_COUNT reset value");
    stats_expect(StatsMarginFill, 32'h0, "MARGIN_FILL reset value");
    stats_expect(StatsHotrowFill, 32'h0, "HOTROW_FILL reset value");
    stats_expect(StatsCmd, 32'h0, "STATS_CMD reads zero");
    for (int s = NumSubch; s < 8; s++) stats_expect(StatsActDrops0 + 4 * s, 32'h0, "ACT_DROPS above NumSubch");
    stats_expect(StatsMarginTopk + 8 * (TopK - 1), 32'h0, "MARGIN_TOPK entry above the fill");
    if (TopK < 64) stats_expect(StatsHotrowTopk + 8 * TopK + 4, 32'h0, "HOTROW_TOPK entry at TopK");
    apb_transfer(1'b0, StatsBase + 16'h0030, '0, value, slverr);
    check(slverr && value == 0, $sformatf("read of 0x3030 in the statistics window: PSLVERR %0d data 0x%08h", slverr,
                                          value));
  endtask

  // windows closing during traffic, the window-closed interrupt and the counters
  task automatic run_stats_windows();
    hot_dump_t dumps [$];
    margin_report_t margins [$];
    hot_dump_t last_dump;
    bit skipped [];
    logic [31:0] value;
    int windows;
    stats_check_reset_registers();
    stats_setup_traffic(2, 40, 90);
    apb_write(RegIrqEnable, 32'h1 << IrqWindow);
    stats_begin(32'h0, 1024);
    check(!irq, "irq_o high before the first window closed");
    fork
      stats_traffic(4 * 1024 + 300);
      begin
        stats_wait_close(0, 4);
        apb_read(RegIrqStatus, value);
        check(value[IrqWindow], $sformatf("IRQ_STATUS 0x%08h: window bit not set after the first close", value));
        check(irq, "irq_o low with the window interrupt enabled and pending");
        apb_write(RegIrqStatus, 32'h1 << IrqWindow);
        repeat (2) @(posedge clk);
        check(!irq, "irq_o stays high after the window bit was cleared");
        apb_read(RegIrqStatus, value);
        check(!value[IrqWindow], $sformatf("IRQ_STATUS 0x%08h: window bit set again before the second close", value));
        stats_wait_close(1, 4);
        apb_read(RegIrqStatus, value);
        check(value[IrqWindow], $sformatf("IRQ_STATUS 0x%08h: window bit not set after the second close", value));
        stats_read(StatsWindowCount, value);
        check(value == 32'(stats_closes(cycle)), $sformatf("WINDOW_COUNT %0d, %0d windows closed", value,
                                                           stats_closes(cycle)));
      end
    join
    stats_wait_close(3, 600);
    windows = int'(stats_closes(cycle));
    stats_expect(StatsWindowCount, 32'(windows), "WINDOW_COUNT");
    stats_expect(StatsDumpSkips, 32'h0, "DUMP_SKIPS with every dump finished in time");
    stats_expect(StatsHotrowBusy, 32'h0, "HOTROW_BUSY");
    // stop the windows, so that the report registers keep the last traced dump
    ctrl_value &= ~(32'h1 << CtrlStats);
    apb_write(RegCtrl, ctrl_value);
    stats_log_on = 1'b0;
    end_capture();
    apb_write(RegIrqEnable, 32'h0);
    stats_collect(dumps, margins);
    skipped = new[windows];
    foreach (skipped[w]) skipped[w] = 1'b0;
    stats_check_dumps(dumps, windows, skipped, last_dump);
    stats_check_hotrow_model(windows, skipped);
    check(dumps.size() >= 3, $sformatf("only %0d dumps in the trace", dumps.size()));
    check(margins.size() == 0, "margin top-k records without a freeze");
    if (dumps.size() > 0) stats_check_hotrow_registers(last_dump);
  endtask

  // one row hammered on each subchannel among background rows that overflow the table
  task automatic run_stats_hammer();
    hot_dump_t dumps [$];
    margin_report_t margins [$];
    hot_dump_t last_dump;
    bit skipped [];
    int windows;
    stats_setup_traffic(2, 10, 200);
    stats_hammer_percent = 30;
    for (int s = 0; s < NumSubch; s++) begin
      stats_hammer_key[s] = stats_key(int'(Cfg.NumRanks) - 1, s % int'(Cfg.NumBankGroups), 1, 'h2A000 + s);
    end
    stats_begin(32'h0, 1024);
    stats_traffic(2 * 1024 + 200);
    stats_wait_close(1, 600);
    windows = int'(stats_closes(cycle));
    // stop the windows, so that the report registers keep the last traced dump
    ctrl_value &= ~(32'h1 << CtrlStats);
    apb_write(RegCtrl, ctrl_value);
    stats_log_on = 1'b0;
    end_capture();
    stats_collect(dumps, margins);
    skipped = new[windows];
    foreach (skipped[w]) skipped[w] = 1'b0;
    stats_check_dumps(dumps, windows, skipped, last_dump);
    stats_check_hotrow_model(windows, skipped);
    foreach (dumps[d]) begin
      bit found [NumSubch];
      for (int s = 0; s < NumSubch; s++) found[s] = 1'b0;
      // the hammered rows are the hottest, so they lead the report
      for (int i = 0; i < dumps[d].report.size() && i < NumSubch; i++) begin
        for (int s = 0; s < NumSubch; s++) begin
          if (dumps[d].report[i].tag == ((longint'(s) << 27) | longint'(stats_hammer_key[s]))) found[s] = 1'b1;
        end
      end
      for (int s = 0; s < NumSubch; s++) begin
        check(found[s], $sformatf("dump %0d: the row hammered on subchannel %0d is not among the first %0d of the report",
                                  d, s, NumSubch));
      end
    end
    if (dumps.size() > 0) stats_check_hotrow_registers(last_dump);
  endtask

  // four ACTs a clock on subchannel 0 for 24 clocks of window 1 fill the ACT queue, which takes two a clock
  task automatic run_stats_overflow();
    hot_dump_t dumps [$];
    margin_report_t margins [$];
    hot_dump_t last_dump;
    bit skipped [];
    int windows;
    longint unsigned refused;
    stats_setup_traffic(1, 30, 40);
    stats_begin(32'h0, 1024);
    stats_traffic(300);
    stats_wait_close(0, 0);
    stats_traffic(300);
    stats_burst_subch = 0;
    stats_traffic(24);
    stats_burst_subch = -1;
    stats_traffic(300);
    stats_wait_close(1, 600);
    windows = int'(stats_closes(cycle));
    stats_log_on = 1'b0;
    end_capture();
    stats_collect(dumps, margins);
    skipped = new[windows];
    foreach (skipped[w]) skipped[w] = 1'b0;
    stats_check_dumps(dumps, windows, skipped, last_dump);
    stats_check_hotrow_model(windows, skipped);
    begin
      hot_entry_t expected [][$];
      bit inexact [][NumSubch];
      longint unsigned refused_all [NumSubch];
      stats_model_windows(ArrivalMin, windows, expected, refused_all, inexact);
      refused = refused_all[0];
    end
    check(refused >= 30, $sformatf("the burst refused only %0d ACTs in the model", refused));
    // only subchannel 0 refused ACTs, in window 1
    foreach (dumps[d]) begin
      foreach (dumps[d].entries[e]) begin
        check(dumps[d].entries[e].inexact == (d == 1 && dumps[d].entries[e].subch == 0),
              $sformatf("dump %0d: subchannel %0d record inexact %0d", d, dumps[d].entries[e].subch,
                        dumps[d].entries[e].inexact));
      end
    end
  endtask

  // margin reports on legal traffic with injected violations, with every rule and then with one rule sampled
  task automatic stats_margin_phase(input int rules[$], input int clocks);
    start_legal_traffic_keep();
    for (int i = 0; i < rules.size(); i++) begin
      repeat (clocks / (rules.size() + 1)) @(posedge clk);
      sched.inject(rules[i], sched.below(NumSubch));
      while (sched.directed_busy()) @(posedge clk);
      check(sched.directed_ok, $sformatf("rule %0d not injected: %s", rules[i], sched.directed_message));
    end
    repeat (clocks / (rules.size() + 1)) @(posedge clk);
    traffic = TrafficIdle;
    repeat (QuietClocks) @(posedge clk);
  endtask

  function automatic void start_legal_traffic_keep();
    if (sched == null) start_legal_traffic();
    traffic = TrafficLegal;
  endfunction

  task automatic stats_freeze_and_check(input string what, output topk_pair_t exact[$]);
    logic [31:0] value;
    int polls;
    bit model_inexact;
    stats_write(StatsCmd, 32'h1);
    polls = 0;
    do begin
      stats_read(StatsStatus, value);
      polls++;
    end while (!value[1] && polls < 100);
    check(value[1] && value[0], $sformatf("%s: STATS_STATUS 0x%08h, margin report not ready after the freeze", what,
                                          value));
    check(!value[2], $sformatf("%s: STATS_STATUS 0x%08h, margin report inexact", what, value));
    stats_exact_topk(stats_samples, exact, model_inexact);
    $display("%s: %0d margin samples, %0d distinct kept by the model", what, stats_samples.size(), exact.size());
    stats_expect(StatsMarginFill, 32'(exact.size()), {what, ": MARGIN_FILL"});
    stats_expect(StatsMarginBusy, 32'h0, {what, ": MARGIN_BUSY"});
    begin
      topk_pair_t report [$];
      for (int n = 0; n < TopK; n++) begin
        logic [31:0] margin;
        logic [31:0] tag;
        stats_read(StatsMarginTopk + 8 * n, margin);
        stats_read(StatsMarginTopk + 8 * n + 4, tag);
        if (n < exact.size()) begin
          report.push_back('{value: longint'($signed(margin)), tag: longint'(tag)});
        end else begin
          check(margin == 0 && tag == 0, $sformatf("%s: MARGIN_TOPK%0d above the fill reads %0d tag 0x%08h", what, n,
                                                   margin, tag));
        end
      end
      if (!value[2]) void'(stats_report_equal(report, exact, {what, ": MARGIN_TOPK"}));
    end
  endtask

  task automatic run_stats_margin();
    topk_pair_t first_exact [$];
    topk_pair_t second_exact [$];
    hot_dump_t dumps [$];
    margin_report_t margins [$];
    logic [31:0] value;
    longint unsigned missed;
    int one_rule;
    int rules [$];
    int no_rules [$];
    pd_timing_t timing;
    skid_limit = 0;
    stats_tm = pd_checker_model_pkg::pdtm_new(NumSubch, int'(Cfg.NumRanks), int'(Cfg.NumBankGroups),
                                              int'(Cfg.NumBanksPerGroup), TsWidth);
    program_timing(team_timing());
    timing = team_timing();
    for (int n = 0; n < NumTimingRegs; n++) pd_checker_model_pkg::pdtm_set_timing(stats_tm, n, int'(timing[n]));
    pd_checker_model_pkg::pdtm_set_enable(stats_tm, 0);
    stats_log_on = 1'b0;
    stats_begin(32'h1 << CtrlChecker, 1 << 21);
    stats_log_on = 1'b0;
    pd_checker_model_pkg::pdtm_set_enable(stats_tm, 1);
    stats_samples.delete();
    stats_margin_on = 1'b1;
    sched = null;
    rules = '{R_RCD, R_RP, R_RRD_S, R_CCD_L, R_FAW};
    stats_margin_phase(rules, 2400);
    stats_margin_on = 1'b0;
    stats_freeze_and_check("every rule sampled", first_exact);

    // samples taken while frozen are missed
    stats_samples.delete();
    stats_margin_on = 1'b1;
    stats_margin_phase(no_rules, 300);
    stats_margin_on = 1'b0;
    missed = stats_samples.size();
    stats_expect(StatsMarginMissed, 32'(missed), "MARGIN_MISSED after traffic while frozen");
    stats_read(StatsStatus, value);
    check(value[2] && value[1], $sformatf("STATS_STATUS 0x%08h: missed pairs did not set the inexact flag", value));
    check(missed > 10, $sformatf("only %0d samples while frozen", missed));

    // clear, then sample one rule
    stats_write(StatsCmd, 32'h2);
    repeat (3) @(posedge clk);
    stats_read(StatsStatus, value);
    check(value[2:0] == 3'b000, $sformatf("STATS_STATUS 0x%08h after the clear", value));
    stats_expect(StatsMarginFill, 32'h0, "MARGIN_FILL after the clear");
    one_rule = R_RCD;
    apb_write(RegMarginMaskLo, 32'h1 << one_rule);
    apb_write(RegMarginMaskHi, 32'h0);
    pd_checker_model_pkg::pdtm_set_margin_mask(stats_tm, longint'(64'h1 << one_rule));
    stats_samples.delete();
    stats_margin_on = 1'b1;
    rules = '{R_RCD, R_RP, R_RCD};
    stats_margin_phase(rules, 1500);
    stats_margin_on = 1'b0;
    stats_freeze_and_check("one rule sampled", second_exact);
    foreach (second_exact[i]) begin
      check(second_exact[i].tag[17:12] == 6'(one_rule), $sformatf("model sample of rule %0d with the mask at one rule",
                                                                 second_exact[i].tag[17:12]));
    end
    check(second_exact.size() > 0 && second_exact[0].value < 0, "the injected tRCD violation is not the first entry");
    apb_write(RegMarginMaskLo, 32'hFFFF_FFFF);
    apb_write(RegMarginMaskHi, 32'h0000_07FF);
    end_capture();
    stats_collect(dumps, margins);
    check(sched.errors == 0, $sformatf("host scheduler broke %0d rules: %s", sched.errors, sched.error_text));
    check(dumps.size() == 0, "hot-row dumps with a window of 2^21 clocks");
    check(margins.size() == 2, $sformatf("%0d margin reports in the trace, expected 2", margins.size()));
    if (margins.size() > 0) begin
      check(!margins[0].inexact, "first margin report in the trace is flagged inexact");
      void'(stats_report_equal(margins[0].report, first_exact, "first margin report in the trace"));
    end
    if (margins.size() > 1) begin
      check(!margins[1].inexact, "second margin report in the trace is flagged inexact");
      void'(stats_report_equal(margins[1].report, second_exact, "second margin report in the trace"));
    end
    stats_tm = -1;
  endtask

  // a build without statistics reads the window as zero, takes no write and writes no statistics record
  task automatic run_stats_absent();
    logic [31:0] value;
    bit slverr;
    stats_setup_traffic(2, 40, 90);
    stats_write(StatsWindow, 32'd2048);
    stats_write(StatsCmd, 32'h1);
    apb_write(RegIrqEnable, 32'h1 << IrqWindow);
    for (int address = 0; address < 'h1000; address += (address < 'h100) ? 4 : 'h44) begin
      apb_transfer(1'b0, StatsBase + 16'(address), '0, value, slverr);
      check(!slverr && value == 0, $sformatf("statistics window 0x%04h: PSLVERR %0d data 0x%08h", StatsBase + address,
                                             slverr, value));
    end
    stats_acts.delete();
    stats_log_on = 1'b1;
    stats_window = 1024;
    begin_capture(32'h1 << CtrlStats);
    stats_write(StatsWindow, 32'd1024);
    stats_traffic(2400);
    stats_log_on = 1'b0;
    check(!irq, "irq_o high in a build without statistics");
    apb_read(RegIrqStatus, value);
    check(!value[IrqWindow], $sformatf("IRQ_STATUS 0x%08h: window bit set without statistics", value));
    stats_expect(StatsWindowCount, 32'h0, "WINDOW_COUNT without statistics");
    stats_expect(StatsActDrops0, 32'h0, "ACT_DROPS0 without statistics");
    end_capture();
    check(pd_dpi_dec_count(mon_dec, CountHotrows) == 0 && pd_dpi_dec_count(mon_dec, CountTopks) == 0,
          $sformatf("%0d hot-row and %0d top-k records without statistics", pd_dpi_dec_count(mon_dec, CountHotrows),
                    pd_dpi_dec_count(mon_dec, CountTopks)));
    check(stats_acts.size() > 1000, $sformatf("only %0d ACTs issued", stats_acts.size()));
    apb_write(RegIrqEnable, 32'h0);
  endtask

  // Dump duration. Each window gets ACTs of a number of distinct keys on every subchannel, one a clock, each
  // key one to three times, and nothing else. STATS_STATUS is read back to back from just before each close,
  // and an observer of the APB port notes the first access clock of every read and its dump bit. Unless the
  // trace path holds the records back, a dump of window w (closing at the end of clock C) must be over by the
  // end of clock C + 64 * NumSubch + 2 * VictimDepth + TopK + 8.
  localparam int DumpBound = 64 * NumSubch + 2 * int'(Cfg.VictimDepth) + TopK + 8;

  bit dump_watch;
  longint unsigned dump_read_clock [$];
  bit dump_read_busy [$];

  always @(posedge clk) begin
    if (rst_ni && dump_watch && apb_req.psel && apb_req.penable && apb_rsp.pready && !apb_req.pwrite &&
        apb_req.paddr == StatsBase + 16'(StatsStatus)) begin
      dump_read_clock.push_back(cycle - 1);
      dump_read_busy.push_back(apb_rsp.prdata[5]);
    end
  end

  function automatic int dump_time_repeats(int key_index);
    return 1 + (key_index * 5) % 3;
  endfunction

  task automatic dump_time_acts(input int keys);
    for (int pass = 1; pass <= 3; pass++) begin
      for (int i = 0; i < keys; i++) begin
        bundle_t bundle;
        if (dump_time_repeats(i) < pass) continue;
        bundle = '0;
        for (int s = 0; s < NumSubch; s++) begin
          int key;
          key = stats_pool_key(s, i);
          bundle[s][0].valid = 1'b1;
          bundle[s][0].cmd = pd_cmd_e'(CmdAct);
          bundle[s][0].rank = pd_rank_t'(key >> 23);
          bundle[s][0].bg = pd_bg_t'((key >> 20) & 7);
          bundle[s][0].bank = pd_bank_t'((key >> 18) & 3);
          bundle[s][0].addr = pd_addr_t'(key & 'h3FFFF);
        end
        bundle_queue.push_back(bundle);
      end
    end
  endtask

  task automatic run_stats_dump_time();
    int plan [$];
    string tables;
    hot_dump_t dumps [$];
    margin_report_t margins [$];
    hot_dump_t last_dump;
    bit skipped [];
    longint unsigned close_clock [$];
    int act_start;
    int windows;
    int d;
    logic [31:0] value;
    if (!$value$plusargs("dump_tables=%s", tables)) tables = "sizes";
    case (tables)
      "sizes": plan = '{0, 5, 40, HotEntries, HotEntries};
      "full": plan = '{HotEntries, HotEntries, HotEntries};
      default: check(1'b0, $sformatf("unknown +dump_tables=%s", tables));
    endcase
    check(DumpBound < 1024, $sformatf("the dump bound %0d is not below the minimum window", DumpBound));
    act_start = (DumpBound + 64 > 400) ? DumpBound + 64 : 400;
    stats_setup_traffic(0, 0, 1);
    stats_begin(32'h0, 1024);
    dump_read_clock.delete();
    dump_read_busy.delete();
    dump_watch = 1'b1;
    foreach (plan[w]) begin
      longint unsigned start;
      longint unsigned close;
      start = stats_start + longint'(w) * stats_window;
      close = start + stats_window - 1;
      close_clock.push_back(close);
      while (cycle < start + longint'(act_start)) @(posedge clk);
      dump_time_acts(plan[w]);
      while (cycle + 8 < close) @(posedge clk);
      do begin
        stats_read(StatsStatus, value);
      end while ((value[5] || cycle <= close + 4) && cycle < close + 1000);
    end
    // the observer takes the last read at the edge that ends it
    repeat (2) @(posedge clk);
    dump_watch = 1'b0;
    windows = int'(stats_closes(cycle));
    check(windows == plan.size(), $sformatf("%0d windows closed, the test expects %0d", windows, plan.size()));
    stats_expect(StatsWindowCount, 32'(windows), "WINDOW_COUNT");
    stats_expect(StatsDumpSkips, 32'h0, "DUMP_SKIPS");
    stats_expect(StatsHotrowBusy, 32'h0, "HOTROW_BUSY");
    // stop the windows, so that the report registers keep the last traced dump
    ctrl_value &= ~(32'h1 << CtrlStats);
    apb_write(RegCtrl, ctrl_value);
    stats_log_on = 1'b0;
    end_capture();

    // duration of each dump from the reads of the dump bit
    foreach (close_clock[w]) begin
      longint unsigned first_busy;
      longint unsigned last_busy;
      longint unsigned first_idle;
      bit busy_seen;
      bit idle_seen;
      busy_seen = 1'b0;
      idle_seen = 1'b0;
      first_busy = 0;
      last_busy = 0;
      first_idle = 0;
      foreach (dump_read_clock[r]) begin
        if (dump_read_clock[r] <= close_clock[w] || dump_read_clock[r] > close_clock[w] + 1000) continue;
        if (idle_seen) break;
        if (dump_read_busy[r]) begin
          if (!busy_seen) first_busy = dump_read_clock[r];
          busy_seen = 1'b1;
          last_busy = dump_read_clock[r];
        end else if (busy_seen) begin
          idle_seen = 1'b1;
          first_idle = dump_read_clock[r];
        end
      end
      check(busy_seen && first_busy <= close_clock[w] + 4,
            $sformatf("window %0d (%0d keys a subchannel): no dump in progress in the first clocks after the close",
                      w, plan[w]));
      check(idle_seen, $sformatf("window %0d (%0d keys a subchannel): the dump still runs 1,000 clocks after the close",
                                 w, plan[w]));
      $display("statistics: window %0d, %0d keys a subchannel: dump in progress up to clock %0d after the close, over at clock %0d, bound %0d",
               w, plan[w], last_busy - close_clock[w], first_idle - close_clock[w], DumpBound);
      check(!busy_seen || last_busy <= close_clock[w] + longint'(DumpBound),
            $sformatf("window %0d (%0d keys a subchannel): STATS_STATUS shows the dump in progress %0d clocks after the close, above the bound of %0d",
                      w, plan[w], last_busy - close_clock[w], DumpBound));
    end

    // the dumped records against the model, and the last record of each dump against the bound
    stats_collect(dumps, margins);
    check(margins.size() == 0, "margin top-k records without a freeze");
    skipped = new[windows];
    foreach (skipped[w]) skipped[w] = 1'b0;
    stats_check_dumps(dumps, windows, skipped, last_dump);
    stats_check_hotrow_model(windows, skipped);
    d = 0;
    foreach (plan[w]) begin
      if (plan[w] == 0) continue;
      if (d >= dumps.size()) break;
      check(dumps[d].entries.size() == plan[w] * NumSubch,
            $sformatf("window %0d: %0d hot-row records for %0d keys on each of %0d subchannels", w,
                      dumps[d].entries.size(), plan[w], NumSubch));
      // a record stamped at phase 0 of clock t is formed in clock t + 1
      check(dumps[d].last_clock + 1 <= close_clock[w] + longint'(DumpBound),
            $sformatf("window %0d: the dump's last record is formed %0d clocks after the close, above the bound of %0d",
                      w, dumps[d].last_clock + 1 - close_clock[w], DumpBound));
      d++;
    end
    if (dumps.size() > 0) stats_check_hotrow_registers(last_dump);
  endtask
