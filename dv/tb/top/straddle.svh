  // straddle flag under a skid backlog

  localparam int StraddleWindow = 32;
  localparam int StraddleRcd = 1000;
  localparam int StraddleRefi = 512;
  localparam int StraddlePostponeLimit = 1;
  localparam int RulePostpone = 7;
  localparam int TimingPostpone = 25;

  typedef enum int {
    LoadsEvery,
    LoadsRandom,
    LoadsOutside,
    LoadsNone,
    LoadsInsideAfter
  } straddle_loads_e;

  // one window: the backlog, the commands under test and the loads
  typedef struct {
    int subch;
    bit backlog [NumSubch];
    int start [NumSubch];
    int length;
    int longest;
    int end_offset;
    int gap;
    int first_clock;
    int first_phase;
    int second_clock;
    int second_phase;
    bit second_at_zero;
    bit marker;
    bit hold;
    straddle_loads_e loads;
  } straddle_case_t;

  typedef struct {
    int tap;
    int phase;
  } straddle_record_t;

  bit straddle_on;
  longint unsigned straddle_stamp [longint unsigned];

  // the offset that stamps each clock
  always @(posedge clk) begin
    if (rst_ni && straddle_on) straddle_stamp[cycle] = systime_load ? ((systime - 8 * cycle) & TsMask) : offset;
  end

  function automatic string straddle_loads_name(straddle_loads_e loads);
    case (loads)
      LoadsEvery: return "every clock";
      LoadsRandom: return "random clocks";
      LoadsOutside: return "every clock outside the pair";
      LoadsNone: return "none";
      default: return "one clock of the pair and every clock after it";
    endcase
  endfunction

  function automatic int straddle_key(int subch, int tap, int phase);
    return (subch * 65536 + tap) * 8 + phase;
  endfunction

  // The skid buffers as the specification releases them: room judged at the start of the clock, five records a
  // clock, oldest first, and no record ahead of an earlier tap clock still held on any subchannel. Returns the
  // drops, and for every record the clock in which it leaves, keyed by straddle_key.
  function automatic int straddle_skid(bundle_t window [$], output int leave [int], output int peak);
    straddle_record_t held [NumSubch][$];
    int drops;
    int total;
    drops = 0;
    peak = 0;
    leave.delete();
    for (int c = 0; c < window.size() + 64; c++) begin
      int count [NumSubch];
      bit changed;
      for (int s = 0; s < NumSubch; s++) begin
        for (int p = 0; p < 8; p++) begin
          if (c < window.size() && window[c][s][p].valid) begin
            if (held[s].size() < int'(Cfg.SkidDepth)) held[s].push_back('{tap: c, phase: p});
            else drops++;
          end
        end
        count[s] = (held[s].size() < ReleasePerClock) ? held[s].size() : ReleasePerClock;
      end
      total = 0;
      for (int s = 0; s < NumSubch; s++) total += held[s].size();
      if (total > peak) peak = total;

      do begin
        int oldest;
        oldest = 32'h7FFF_FFFF;
        changed = 1'b0;
        for (int s = 0; s < NumSubch; s++) begin
          if (count[s] < held[s].size() && held[s][count[s]].tap < oldest) oldest = held[s][count[s]].tap;
        end
        for (int s = 0; s < NumSubch; s++) begin
          while (count[s] > 0 && held[s][count[s]-1].tap > oldest) begin
            count[s]--;
            changed = 1'b1;
          end
        end
      end while (changed);

      for (int s = 0; s < NumSubch; s++) begin
        for (int i = 0; i < count[s]; i++) begin
          straddle_record_t record;
          record = held[s].pop_front();
          leave[straddle_key(s, record.tap, record.phase)] = c;
        end
      end
    end
    return drops;
  endfunction

  function automatic pd_slot_t straddle_backlog_slot();
    pd_slot_t slot;
    slot = refresh_slot(CmdPrePb, 1, $urandom_range(Cfg.NumBankGroups - 1), $urandom_range(Cfg.NumBanksPerGroup - 1));
    return slot;
  endfunction

  function automatic bit straddle_backlogged(straddle_case_t plan, int subch, int clock);
    return plan.backlog[subch] && clock >= plan.start[subch] && clock < plan.start[subch] + plan.length;
  endfunction

  // The later command sits near the end of the longest backlog and the earlier one gap clocks before it. A
  // command in a backlog clock of its own subchannel takes phase 0, and the slot after it is left empty because
  // ACT and RD are two-CK commands.
  function automatic void straddle_place(ref straddle_case_t plan, input int length);
    int last_start;
    plan.length = length;
    last_start = 0;
    for (int s = 0; s < NumSubch; s++) begin
      if (plan.backlog[s] && plan.start[s] > last_start) last_start = plan.start[s];
    end
    plan.second_clock = last_start + length - 1 + plan.end_offset;
    if (plan.second_clock < plan.gap) plan.second_clock = plan.gap;
    plan.first_clock = plan.second_clock - plan.gap;
    if (straddle_backlogged(plan, plan.subch, plan.first_clock)) plan.first_phase = 0;
    if (plan.gap == 0) begin
      if (plan.second_phase < plan.first_phase + 2) plan.second_phase = plan.first_phase + 2;
    end else if (straddle_backlogged(plan, plan.subch, plan.second_clock) && plan.second_at_zero) begin
      plan.second_phase = 0;
    end
  endfunction

  // pair of ACT and RD (or, with no pair, a REFab at first_clock and a marker PREpb of rank 1 at phase 0 of the
  // rise's clock), the backlog PREpbs of rank 1, and the PREpb that closes the pair's bank at the end of the
  // window
  function automatic void straddle_bundles(straddle_case_t plan, bit pair, int clocks, output bundle_t window [$]);
    window.delete();
    for (int c = 0; c < clocks; c++) begin
      bundle_t bundle;
      bundle = '0;
      for (int s = 0; s < NumSubch; s++) begin
        if (straddle_backlogged(plan, s, c)) begin
          for (int p = 1; p < 8; p++) bundle[s][p] = straddle_backlog_slot();
        end
      end
      if (c == plan.first_clock) begin
        bundle[plan.subch][plan.first_phase] = refresh_slot(pair ? CmdAct : CmdRefAb, 0, 0, 0);
        if (pair) begin
          bundle[plan.subch][plan.first_phase].addr = pd_addr_t'(18'h00100);
          if (plan.first_phase < 7) bundle[plan.subch][plan.first_phase + 1] = '0;
        end
      end
      if (pair && c == plan.second_clock) begin
        bundle[plan.subch][plan.second_phase] = refresh_slot(CmdRd, 0, 0, 0);
        bundle[plan.subch][plan.second_phase].addr = pd_addr_t'($urandom_range(11'h7FF));
        if (plan.second_phase < 7) bundle[plan.subch][plan.second_phase + 1] = '0;
      end
      if (pair && c == clocks - 1) bundle[plan.subch][0] = refresh_slot(CmdPrePb, 0, 0, 0);
      if (!pair && plan.marker && c == plan.second_clock) bundle[plan.subch][0] = straddle_backlog_slot();
      window.push_back(bundle);
    end
  endfunction

  // Backlog subchannels of case k: the pair's own, the other one, or in wide builds also a random set with
  // staggered starts. The backlog length is then drawn up to the longest that the skid model shows without a
  // drop, and is that longest one time in three. The caller sets the gap between the two commands. A case with
  // hold set takes a backlog on its own subchannel alone that covers both commands, the later one in one of
  // the backlog's last three clocks, so that the skid model holds it.
  function automatic void straddle_draw(ref straddle_case_t plan, input int k, input bit pair, input int clocks,
                                        input int subch);
    bundle_t window [$];
    int leave [int];
    int peak;
    int mode;
    mode = k % 4;
    foreach (plan.backlog[s]) begin
      plan.backlog[s] = 1'b0;
      plan.start[s] = 0;
    end
    if (plan.hold) begin
      plan.subch = (subch >= 0) ? subch : 0;
      plan.backlog[plan.subch] = 1'b1;
    end else if (NumSubch > 2 && k % 8 >= 4) begin
      int count;
      plan.subch = $urandom_range(NumSubch - 1);
      count = 0;
      while (count == 0) begin
        for (int s = 0; s < NumSubch; s++) begin
          plan.backlog[s] = 1'($urandom_range(1));
          plan.start[s] = $urandom_range(3);
          if (plan.backlog[s]) count++;
        end
      end
    end else if (subch >= 0) begin
      plan.subch = subch;
      plan.backlog[(mode % 2 == 0) ? subch : NumSubch - 1 - subch] = 1'b1;
    end else begin
      plan.subch = (mode == 1 || mode == 2) ? NumSubch - 1 : 0;
      plan.backlog[(mode == 0 || mode == 2) ? 0 : NumSubch - 1] = 1'b1;
    end
    if (subch >= 0) plan.subch = subch;
    plan.end_offset = plan.hold ? -int'($urandom_range(2)) : int'($urandom_range(5)) - 3;
    plan.first_phase = $urandom_range(4);
    plan.second_phase = $urandom_range(6);
    plan.second_at_zero = 1'($urandom_range(3) != 0);
    plan.loads = straddle_loads_e'((k / 4) % 5);

    plan.longest = 0;
    for (int length = 1; length <= 24; length++) begin
      straddle_place(plan, length);
      if (plan.second_clock > clocks - 8) break;
      straddle_bundles(plan, pair, clocks, window);
      if (straddle_skid(window, leave, peak) != 0) break;
      plan.longest = length;
    end
    check(plan.longest > 0, $sformatf("case %0d: no backlog length fits without a drop", k));
    if (plan.hold) begin
      int shortest;
      shortest = plan.gap + 1 - plan.end_offset;
      check(plan.longest >= shortest,
            $sformatf("case %0d: the backlog that holds the later command needs %0d clocks, %0d fit without a drop",
                      k, shortest, plan.longest));
      straddle_place(plan, (plan.longest > shortest) ? $urandom_range(plan.longest, shortest) : plan.longest);
    end else if ($urandom_range(2) == 0) straddle_place(plan, plan.longest);
    else straddle_place(plan, $urandom_range(plan.longest, 1));
  endfunction

  // The planned loads of a window of the given clocks, around an interval (after, upto] in window clocks.
  function automatic void straddle_plan_loads(straddle_loads_e loads, int clocks, int after, int upto,
                                              output bit load [$]);
    int chosen;
    chosen = (upto > after) ? $urandom_range(upto, after + 1) : -1;
    load.delete();
    for (int c = 0; c < clocks; c++) begin
      case (loads)
        LoadsEvery: load.push_back(1'b1);
        LoadsRandom: load.push_back($urandom_range(2) == 0);
        LoadsOutside: load.push_back(!(c > after && c <= upto));
        LoadsNone: load.push_back(1'b0);
        default: load.push_back(c == chosen || c > upto);
      endcase
    end
  endfunction

  // the flag the specification gives for a reference at CK first and a later command or rise at CK second
  function automatic bit straddle_due(longint unsigned first, longint unsigned second, output int between);
    between = 0;
    foreach (latency_load_cycles[i]) begin
      if (8 * latency_load_cycles[i] > first && 8 * latency_load_cycles[i] <= second) between++;
    end
    return between > 0;
  endfunction

  function automatic string straddle_backlog_text(straddle_case_t plan);
    string text;
    text = "";
    for (int s = 0; s < NumSubch; s++) begin
      if (plan.backlog[s]) text = {text, (text == "") ? "" : ",", $sformatf("%0d", s)};
      if (plan.backlog[s] && plan.start[s] != 0) text = {text, $sformatf("+%0d", plan.start[s])};
    end
    return text;
  endfunction

  task automatic straddle_begin(input int refi);
    latency_timing_clear();
    apb_write(RegTiming0 + 16'(4 * TimingRcd), 32'(refi == 0 ? StraddleRcd : 0));
    apb_write(RegTiming0 + 16'(4 * TimingRaaMmt), 32'hFFFF);
    if (refi != 0) begin
      apb_write(RegTiming0 + 16'(4 * TimingRefi), 32'(refi));
      apb_write(RegTiming0 + 16'(4 * TimingPostpone), 32'(StraddlePostponeLimit));
    end
    apb_write(RegRuleEnableLo, 32'hFFFF_FFFF);
    apb_write(RegRuleEnableHi, 32'hFFFF_FFFF);
    latency_begin();
    straddle_stamp.delete();
    begin_capture(32'h1 << CtrlChecker);
    latency_on = 1'b1;
    straddle_on = 1'b1;
    quiet(64);
  endtask

  // Both values of the flag must be due under a backlog, so that a flag stuck at either value fails.
  function automatic void straddle_tally(string what, bit due [$], bit got [$], bit found [$], int held [$]);
    int due_count [2];
    int held_count [2];
    int wrong [2];
    due_count = '{0, 0};
    held_count = '{0, 0};
    wrong = '{0, 0};
    foreach (due[e]) begin
      due_count[due[e]]++;
      if (held[e] > 0) held_count[due[e]]++;
      if (found[e] && got[e] != due[e]) wrong[due[e]]++;
    end
    $display("%s: straddle due 1 in %0d (%0d held in the skid buffer), due 0 in %0d (%0d held)",
             what, due_count[1], held_count[1], due_count[0], held_count[0]);
    $display("%s: straddle wrong in %0d of %0d where 1 is due and in %0d of %0d where 0 is due", what, wrong[1],
             due_count[1], wrong[0], due_count[0]);
    check(held_count[1] > 0 && held_count[0] > 0,
          $sformatf("%s: the run did not make both values due under a backlog (%0d and %0d)", what, held_count[1],
                    held_count[0]));
  endfunction

  // No drop anywhere, every load in its own time-load record.
  task automatic straddle_end(input int records, input int loads);
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    latency_on = 1'b0;
    straddle_on = 1'b0;
    end_capture();
    check_capture_registers();
    expect_reg(RegSideDrops, 32'h0, '1, "SIDE_DROPS");
    for (int s = 0; s < NumSubch; s++) begin
      check(pd_dpi_dec_count(mon_dec, CountSkidLost0 + s) == 0,
            $sformatf("subchannel %0d: %0d commands lost at the skid buffer", s,
                      pd_dpi_dec_count(mon_dec, CountSkidLost0 + s)));
    end
    check(pd_dpi_dec_count(mon_dec, CountViolations) == longint'(records),
          $sformatf("%0d violation records decoded, expected %0d", pd_dpi_dec_count(mon_dec, CountViolations),
                    records));
    check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == longint'(loads),
          $sformatf("%0d time-load records decoded, %0d loads applied", pd_dpi_dec_count(mon_dec, CountTimeLoads),
                    loads));
    // The wide build's readout of about a thousand lines takes minutes in the simulator, and the monitor has
    // decoded the same lines, so the readout runs only in the narrow builds.
    if (NumSubch > 2) return;
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
    check(pd_dpi_dec_count(buf_dec, CountViolations) == longint'(records),
          $sformatf("%0d violation records read back over APB, expected %0d",
                    pd_dpi_dec_count(buf_dec, CountViolations), records));
  endtask

  // ACT and RD pairs against a tRCD of 1,000 behind a backlog of PREpbs of rank 1, seven a clock, with loads of
  // random values in every clock of the window, in random clocks, outside the pair, in none, or in one clock of
  // the pair and every clock after the RD.
  task automatic run_straddle_backlog();
    localparam int Gaps [6] = '{0, 1, 2, 3, 4, 6};
    expected_viol_t expected [$];
    int index_of [$];
    bit due [$];
    bit got [$];
    bit found [$];
    int held [$];
    int cases;
    int worst;
    int loads;
    check(Cfg.HasChecker && NumSubch > 1 && Cfg.NumRanks > 1, "the test needs the checker, two subchannels and two ranks");
    if (!$value$plusargs("cases=%d", cases)) cases = 60;
    straddle_begin(0);

    loads = 0;
    for (int k = 0; k < cases; k++) begin
      straddle_case_t plan;
      bundle_t window [$];
      bit load [$];
      int leave [int];
      int peak;
      int act;
      int rd;
      int between;
      int rd_held;
      int first_loads;
      longint unsigned start;
      longint unsigned first_clock;
      longint unsigned first_ck;
      longint unsigned second_ck;
      expected_viol_t viol;
      plan.gap = Gaps[$urandom_range(5)];
      plan.hold = 1'b0;
      straddle_draw(plan, k, 1'b1, StraddleWindow, -1);
      straddle_bundles(plan, 1'b1, StraddleWindow, window);
      check(straddle_skid(window, leave, peak) == 0, $sformatf("case %0d: the skid model drops", k));
      rd_held = leave[straddle_key(plan.subch, plan.second_clock, plan.second_phase)] - plan.second_clock;
      straddle_plan_loads(plan.loads, StraddleWindow, plan.first_clock, plan.second_clock, load);

      // a random clock b, with the skid buffers empty
      repeat ($urandom_range(24)) @(posedge clk);
      start = cycle;
      first_loads = latency_load_cycles.size();
      @(negedge clk);
      first_clock = cycle + 1;
      foreach (window[c]) begin
        planned_load_t planned;
        planned.load = load[c];
        planned.value = {$urandom, $urandom};
        if (load[c]) loads++;
        bundle_queue.push_back(window[c]);
        load_queue.push_back(planned);
      end
      wait_bundles();
      repeat (40) @(posedge clk);

      act = latency_find_sample(plan.subch, CmdAct, 0, 0, 0, start);
      rd = latency_find_sample(plan.subch, CmdRd, 0, 0, 0, start);
      check(act >= 0 && rd >= 0, $sformatf("case %0d: the ACT or the RD was never sampled", k));
      if (act < 0 || rd < 0) continue;
      check(latency_sampled[act].cycle == first_clock + longint'(plan.first_clock) &&
              latency_sampled[rd].cycle == first_clock + longint'(plan.second_clock),
            $sformatf("case %0d: ACT sampled at clock %0d and RD at %0d, planned %0d and %0d", k,
                      latency_sampled[act].cycle, latency_sampled[rd].cycle, first_clock + plan.first_clock,
                      first_clock + plan.second_clock));
      foreach (load[c]) begin
        bit seen;
        seen = 1'b0;
        for (int i = first_loads; i < latency_load_cycles.size(); i++) begin
          if (latency_load_cycles[i] == first_clock + longint'(c)) seen = 1'b1;
        end
        check(seen == load[c], $sformatf("case %0d: load %s in window clock %0d, planned %0d", k,
                                         seen ? "seen" : "not seen", c, load[c]));
      end

      first_ck = 8 * latency_sampled[act].cycle + longint'(plan.first_phase);
      second_ck = 8 * latency_sampled[rd].cycle + longint'(plan.second_phase);
      check(latency_sampled[rd].ts == ((second_ck + straddle_stamp[latency_sampled[rd].cycle]) & TsMask),
            $sformatf("case %0d: RD stamped 0x%0h, its clock's base gives 0x%0h", k, latency_sampled[rd].ts,
                      (second_ck + straddle_stamp[latency_sampled[rd].cycle]) & TsMask));
      viol.subch = plan.subch;
      viol.rule = RuleRcd;
      viol.rank = 0;
      viol.bg = 0;
      viol.bank = 0;
      viol.first_cmd = CmdAct;
      viol.second_cmd = CmdRd;
      viol.programmed = StraddleRcd;
      viol.second_ts = latency_sampled[rd].ts;
      viol.first_ts = (viol.second_ts - (second_ck - first_ck)) & TsMask;
      viol.second_cycle = latency_sampled[rd].cycle;
      viol.straddle = straddle_due(first_ck, second_ck, between);
      expected.push_back(viol);
      due.push_back(viol.straddle);
      held.push_back(rd_held);
      $display("case %0d: subch %0d, backlog on %s for %0d clocks (longest %0d, %0d records held at most), ACT at clock %0d phase %0d, RD %0d clocks later at phase %0d and held %0d clocks, loads in %s, %0d in the pair, straddle %0d",
               k, plan.subch, straddle_backlog_text(plan), plan.length, plan.longest, peak, plan.first_clock,
               plan.first_phase, plan.gap, plan.second_phase, rd_held, straddle_loads_name(plan.loads), between,
               viol.straddle);
    end

    worst = latency_match(expected, "case", index_of, 1'b0);
    foreach (expected[e]) begin
      found.push_back(index_of[e] >= 0);
      got.push_back(index_of[e] >= 0 ? latency_written[longint'(index_of[e])].fields[8] : 1'b0);
    end
    straddle_tally("pairs", due, got, found, held);
    if (worst >= 0) $display("violation latency: at most %0d clocks behind the backlogs (not bounded)", worst);
    straddle_end(expected.size(), loads);
  endtask

  // REF_POSTPONE reports at the rises of rank 0 of one subchannel, tREFI 512 and a postponement limit of one,
  // with one REFab between each two rises after the second. Around each rise a backlog and loads as in the pair
  // test, the interval that decides the flag running from the REFab to the rise. A PREpb of rank 1 in the rise's
  // clock makes that clock's base the base of the subchannel's last command. +no_marker leaves it out, so that
  // the subchannel can be idle from the REFab to the rise while loads move the base. Every kind of loads but the
  // random one decides the flag alone, and every fourth case, the first of each kind among them, has its rise held
  // in the skid buffer, so that both values are due under a backlog in every seed.
  task automatic run_straddle_postpone();
    localparam int Period = StraddleRefi / 8;
    localparam int Half = Period / 2;
    expected_viol_t expected [$];
    bit due [$];
    bit got [$];
    bit found [$];
    int held [$];
    int rise_phase;
    int rank_subch;
    int base_wrong;
    bit marker;
    int cases;
    int loads;
    int first_loads;
    longint unsigned start;
    longint unsigned first_clock;
    longint unsigned rises [$];
    longint unsigned references [$];
    written_viol_t reports [$];
    check(Cfg.HasChecker && NumSubch > 1 && Cfg.NumRanks > 1, "the test needs the checker, two subchannels and two ranks");
    if (!$value$plusargs("cases=%d", cases)) cases = 24;
    check(cases > 8,
          $sformatf("%0d cases, but the first case whose loads always leave the flag due 0 is case 8", cases));
    marker = !$test$plusargs("no_marker");
    base_wrong = 0;
    rank_subch = $urandom_range(NumSubch - 1);
    rise_phase = $urandom_range(7);
    straddle_begin(StraddleRefi);

    // PREab, then the first REFab in window clock 1, which starts the rises
    @(negedge clk);
    start = cycle;
    first_clock = cycle + 1;
    first_loads = latency_load_cycles.size();
    begin
      bundle_t bundle;
      bundle = '0;
      bundle[rank_subch][2] = refresh_slot(CmdPreAb, 0, 0, 0);
      bundle_queue.push_back(bundle);
      load_queue.push_back('{load: 1'b0, value: '0});
      bundle = '0;
      bundle[rank_subch][rise_phase] = refresh_slot(CmdRefAb, 0, 0, 0);
      bundle_queue.push_back(bundle);
      load_queue.push_back('{load: 1'b0, value: '0});
      for (int c = 2; c < 2 * Period + 1 - Half; c++) begin
        bundle_queue.push_back('0);
        load_queue.push_back('{load: 1'b0, value: '0});
      end
    end
    references.push_back(8 * (first_clock + 1) + longint'(rise_phase));

    // case k around the rise at window clock 1 + (k + 2) * Period; the REFab of case k follows the rise before
    loads = 0;
    for (int k = 0; k < cases; k++) begin
      straddle_case_t plan;
      bundle_t window [$];
      bit load [$];
      int leave [int];
      int peak;
      int rise;
      int refresh;
      int last;
      rise = Half;
      // the draw places the REFab as it would an ACT and the rise as the RD, and the window is then moved so
      // that the rise falls in its middle
      plan.hold = (k % 4 == 0);
      plan.gap = plan.hold ? $urandom_range(6, 1) : $urandom_range(Half - 6, 1);
      plan.marker = marker;
      straddle_draw(plan, k, 1'b0, Period, rank_subch);
      foreach (plan.start[s]) plan.start[s] += rise - plan.second_clock;
      refresh = (k == 0) ? -1 : plan.first_clock + rise - plan.second_clock;
      plan.first_clock = refresh;
      plan.second_clock = rise;
      straddle_bundles(plan, 1'b0, Period, window);
      check(straddle_skid(window, leave, peak) == 0, $sformatf("case %0d: the skid model drops", k));
      last = -1;
      foreach (leave[key]) begin
        if (key / (8 * 65536) == rank_subch && (key / 8) % 65536 <= rise && leave[key] - rise > last) begin
          last = leave[key] - rise;
        end
      end
      held.push_back(last > 0 ? last : 0);
      check(!plan.hold || last > 0, $sformatf("case %0d: the rise was planned in the backlog but is not held", k));
      straddle_plan_loads(plan.loads, Period, refresh, rise, load);
      foreach (window[c]) begin
        planned_load_t planned;
        planned.load = load[c];
        planned.value = {$urandom, $urandom};
        if (load[c]) loads++;
        bundle_queue.push_back(window[c]);
        load_queue.push_back(planned);
      end
      rises.push_back(8 * (first_clock + 1 + longint'(k + 2) * Period) + longint'(rise_phase));
      if (refresh >= 0) begin
        references.push_back(8 * (first_clock + 1 + longint'(k + 1) * Period + Half + longint'(refresh)) +
                             longint'(plan.first_phase));
      end
      $display("case %0d: subch %0d, backlog on %s for %0d clocks (longest %0d, %0d records held at most), %s, rise held %0d clocks, loads in %s",
               k, plan.subch, straddle_backlog_text(plan), plan.length, plan.longest, peak,
               (refresh >= 0) ? $sformatf("REFab %0d clocks before the rise at phase %0d", rise - refresh,
                                          plan.first_phase) : "no REFab since the first", held[k],
               straddle_loads_name(plan.loads));
    end
    wait_bundles();
    repeat (64) @(posedge clk);

    // every REFab sampled where planned
    foreach (references[i]) begin
      int found_at;
      found_at = latency_find_sample(rank_subch, CmdRefAb, 0, 0, 0, (i == 0) ? start : references[i-1] / 8 + 1);
      check(found_at >= 0 && 8 * latency_sampled[found_at].cycle + (references[i] % 8) == references[i],
            $sformatf("REFab %0d not sampled at CK %0d", i, references[i]));
    end

    // the reports, in trace order
    foreach (latency_written[index]) begin
      if (latency_written[index].rule == RulePostpone && latency_written[index].subch == rank_subch) begin
        reports.push_back(latency_written[index]);
      end
    end
    check(latency_written.size() == reports.size(),
          $sformatf("%0d violation records written, %0d of them postponement reports of subchannel %0d",
                    latency_written.size(), reports.size(), rank_subch));
    check(reports.size() == rises.size(), $sformatf("%0d postponement reports, %0d expected", reports.size(),
                                                    rises.size()));
    foreach (rises[k]) begin
      written_viol_t report;
      longint unsigned rise_ts;
      longint unsigned reference;
      int between;
      bit flag;
      reference = references[k];
      flag = straddle_due(reference, rises[k], between);
      due.push_back(flag);
      rise_ts = (rises[k] + straddle_stamp[rises[k] / 8]) & TsMask;
      if (k >= reports.size()) begin
        found.push_back(1'b0);
        got.push_back(1'b0);
        continue;
      end
      report = reports[k];
      found.push_back(1'b1);
      got.push_back(report.fields[8]);
      check(report.fields[8] == flag,
            $sformatf("case %0d: straddle %0d, due %0d (%0d loads after the REFab at CK %0d and up to the rise at CK %0d)",
                      k, report.fields[8], flag, between, reference, rises[k]));
      check(int'(report.fields[23:16]) == 0 && int'(report.fields[31:24]) == 0 && int'(report.fields[39:32]) == 0 &&
              int'(report.fields[47:40]) == CmdRefAb && int'(report.fields[55:48]) == 0,
            $sformatf("case %0d: rank %0d bg %0d bank %0d commands %0d, %0d, expected 0 0 0 %0d, 0", k,
                      report.fields[23:16], report.fields[31:24], report.fields[39:32], report.fields[47:40],
                      report.fields[55:48], CmdRefAb));
      check(report.spacing[31:0] == StraddlePostponeLimit + 1 && int'(report.spacing[63:32]) == StraddlePostponeLimit,
            $sformatf("case %0d: measured %0d programmed %0d, expected %0d and %0d", k, report.spacing[31:0],
                      report.spacing[63:32], StraddlePostponeLimit + 1, StraddlePostponeLimit));
      check(((report.second_ts - report.first_ts) & TsMask) == rises[k] - reference,
            $sformatf("case %0d: timestamps 0x%0h and 0x%0h, %0d CK apart, expected %0d", k, report.first_ts,
                      report.second_ts, (report.second_ts - report.first_ts) & TsMask, rises[k] - reference));
      if (report.second_ts != rise_ts) begin
        longint unsigned used;
        used = rises[k] / 8;
        while (used > reference / 8 && straddle_stamp[used] != ((report.second_ts - rises[k]) & TsMask)) used--;
        base_wrong++;
        check(1'b0, $sformatf("case %0d: the rise at CK %0d reads 0x%0h, 0x%0h in its clock's base (%s)", k,
                              rises[k], report.second_ts, rise_ts,
                              (straddle_stamp[used] == ((report.second_ts - rises[k]) & TsMask)) ?
                                $sformatf("the report's base is that of clock %0d, %0d before the rise's", used,
                                          rises[k] / 8 - used) :
                                "the report's base is that of no clock from the REFab to the rise"));
      end
      $display("case %0d: rise at clock %0d, report %0d written at clock %0d (%0d clocks), straddle %0d, due %0d",
               k, rises[k] / 8, report.index, report.cycle, report.cycle - rises[k] / 8, report.fields[8], flag);
    end
    straddle_tally("postponement reports", due, got, found, held);
    $display("postponement reports: %0d of %0d with timestamps outside the rise's base", base_wrong, reports.size());
    check(latency_load_cycles.size() - first_loads == loads,
          $sformatf("%0d loads seen, %0d planned", latency_load_cycles.size() - first_loads, loads));
    straddle_end(rises.size(), loads);
  endtask
