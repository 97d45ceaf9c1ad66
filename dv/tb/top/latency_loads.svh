  // pair window of the load tests, in queued clocks
  localparam int LoadWindow = 14;
  localparam int LoadRdClock = 6;
  localparam int LoadActClock = LoadRdClock - 2;

  // refresh groups of the run load test
  localparam int RunLoadMembers = 3;
  localparam int RunLoadSpacing = 8;
  localparam int RunLoadGroup = RunLoadMembers * RunLoadSpacing;

  // a planned load, in clocks from the RD's tap clock
  typedef struct {
    int delta;
    bit keep;
  } near_load_t;

  // offset change of a load that moves the time base, different for every load of a test
  function automatic longint unsigned latency_load_jump(int k, int n);
    if ((k + n) % 3 == 1) return 64'h0000_0001_0000_0000 + 64'(k) * 64'h1111 + 64'(n) * 64'h40;
    if ((k + n) % 3 == 2) return 64'h0000_0000_0005_0000 + 64'(k) * 64'h10 + 64'(n);
    return -64'h0007_3210 - 64'(k) - 64'(n) * 64'h100;
  endfunction

  // RD and WR of rank 1 to the bank 0 of each bank group, opened at the start
  function automatic pd_slot_t latency_filler_slot(int cmd, int bg);
    pd_slot_t slot;
    slot = '0;
    slot.valid = 1'b1;
    slot.cmd = pd_cmd_e'(cmd);
    slot.rank = pd_rank_t'(1);
    slot.bg = pd_bg_t'(bg);
    slot.addr = pd_addr_t'($urandom_range(11'h7FF));
    return slot;
  endfunction

  // One command on the pair's subchannel clear of the pair's phases, and two on every other subchannel. With
  // every timing register zero but tRCD, and the banks opened long before, none of them breaks a rule.
  function automatic bundle_t latency_fill(int subch, int phase, int step);
    bundle_t bundle;
    bundle = '0;
    for (int s = 0; s < NumSubch; s++) begin
      if (s == subch) begin
        bundle[s][(phase >= 3) ? phase - 3 : phase + 3] =
          latency_filler_slot((step % 2 == 0) ? CmdRd : CmdWr, step % int'(Cfg.NumBankGroups));
      end else begin
        bundle[s][step % 3] = latency_filler_slot(CmdRd, (step + s) % int'(Cfg.NumBankGroups));
        bundle[s][step % 3 + 4] = latency_filler_slot(CmdWr, (step + s + 3) % int'(Cfg.NumBankGroups));
      end
    end
    return bundle;
  endfunction

  // ACT and RD pairs against a tRCD of 100 with system-time loads near the RD, as in +viol_load.
  // +load_pair: two loads 1 to 4 clocks apart, the pair at each spacing swept over 6 clocks before to 4 after
  // the RD's tap clock, each load keeping or moving the offset.
  // +load_traffic: one load from 6 clocks before to 4 after the RD, keeping and moving, while rank 1 of every
  // subchannel reads and writes in every clock of the pair's window, the pair's own clocks included. Two pairs
  // without a load come first.
  task automatic run_viol_latency_loads();
    expected_viol_t expected [$];
    int index_of [$];
    near_load_t plans [$][$];
    string plan_text [$];
    int loads_before;
    int pairs_on [NumSubch];
    int worst;
    bit traffic;
    string mode;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    traffic = $test$plusargs("load_traffic");
    check(traffic != $test$plusargs("load_pair"), "set exactly one of +load_pair and +load_traffic");
    if (traffic) check(NumSubch > 1 && Cfg.NumRanks > 1, "+load_traffic needs two subchannels and two ranks");

    // load plans
    if (traffic) begin
      // two pairs without a load first, the same traffic's own figure
      for (int n = 0; n < 2; n++) begin
        near_load_t plan [$];
        plans.push_back(plan);
      end
      for (int delta = -6; delta <= 4; delta++) begin
        for (int keep = 1; keep >= 0; keep--) begin
          near_load_t plan [$];
          plan.push_back('{delta: delta, keep: bit'(keep)});
          plans.push_back(plan);
        end
      end
    end else begin
      for (int apart = 1; apart <= 4; apart++) begin
        for (int delta = -6; delta + apart <= 4; delta++) begin
          near_load_t plan [$];
          plan.push_back('{delta: delta, keep: (plans.size() % 2 == 0)});
          plan.push_back('{delta: delta + apart, keep: ((plans.size() / 2) % 2 == 0)});
          plans.push_back(plan);
        end
      end
    end
    mode = codec_on ? ", codec on" : "";
    mode = {mode, traffic ? ", one load from 6 clocks before to 4 after with rank 1 busy on every subchannel"
                          : ", two loads 1 to 4 clocks apart from 6 clocks before to 4 after"};

    latency_timing_clear();
    apb_write(RegTiming0 + 16'(4 * TimingRcd), 32'd100);
    apb_write(RegTiming0 + 16'(4 * TimingRaaMmt), 32'hFFFF);
    latency_begin();
    begin_capture(32'h1 << CtrlChecker);
    latency_on = 1'b1;
    quiet(64);

    // rank 1 banks for the filler, opened more than tRCD before their first RD
    if (traffic) begin
      for (int c = 0; c < (int'(Cfg.NumBankGroups) + 3) / 4; c++) begin
        bundle_t bundle;
        bundle = '0;
        for (int s = 0; s < NumSubch; s++) begin
          for (int n = 0; n < 4 && 4 * c + n < int'(Cfg.NumBankGroups); n++) begin
            bundle[s][2 * n] = latency_filler_slot(CmdAct, 4 * c + n);
            bundle[s][2 * n].addr = pd_addr_t'(18'h00200 + 4 * c + n);
          end
        end
        bundle_queue.push_back(bundle);
      end
      wait_bundles();
      repeat (40) @(posedge clk);
    end

    loads_before = 0;
    foreach (pairs_on[s]) pairs_on[s] = 0;
    for (int k = 0; k < plans.size(); k++) begin
      expected_viol_t viol;
      near_load_t plan [$];
      pd_slot_t slot;
      longint unsigned start;
      longint unsigned first_clock;
      longint unsigned running;
      longint unsigned load_clock [$];
      int act;
      int rd;
      int phase;
      int bank_index;
      string text;
      // each subchannel sees both kinds of load at each distance, and its pairs take its banks in turn
      viol.subch = (k + k / 2) % NumSubch;
      bank_index = pairs_on[viol.subch];
      pairs_on[viol.subch]++;
      check(bank_index < int'(Cfg.NumBankGroups * Cfg.NumBanksPerGroup),
            $sformatf("pair %0d: no closed bank of rank 0 left on subchannel %0d", k, viol.subch));
      viol.rule = RuleRcd;
      viol.rank = 0;
      viol.bg = bank_index % int'(Cfg.NumBankGroups);
      viol.bank = (bank_index / int'(Cfg.NumBankGroups)) % int'(Cfg.NumBanksPerGroup);
      viol.first_cmd = CmdAct;
      viol.second_cmd = CmdRd;
      viol.programmed = 100;
      viol.straddle = 1'b0;
      phase = (3 * k) % 7;
      slot = '0;
      slot.valid = 1'b1;
      slot.bg = pd_bg_t'(viol.bg);
      slot.bank = pd_bank_t'(viol.bank);
      slot.cmd = pd_cmd_e'(CmdAct);
      slot.addr = pd_addr_t'(18'h00123 + k);
      plan = plans[k];
      text = (plan.size() == 0) ? "none" : "";
      foreach (plan[n]) begin
        text = {text, (n == 0) ? "" : " and ", $sformatf("%0d (%s)", plan[n].delta, plan[n].keep ? "keeps" : "moves")};
        if (plan[n].delta > LoadActClock - LoadRdClock && plan[n].delta <= 0) viol.straddle = 1'b1;
      end
      plan_text.push_back(text);

      // queued between edges, so entry c is in the tap at clock first_clock + c
      start = cycle;
      @(negedge clk);
      first_clock = cycle + 1;
      running = offset;
      for (int c = 0; c < LoadWindow; c++) begin
        bundle_t bundle;
        planned_load_t planned;
        bundle = traffic ? latency_fill(viol.subch, phase, k + c) : '0;
        if (c == LoadActClock) bundle[viol.subch][phase] = slot;
        if (c == LoadRdClock) begin
          slot.cmd = pd_cmd_e'(CmdRd);
          slot.addr = pd_addr_t'(11'h010 + 8 * k);
          bundle[viol.subch][phase] = slot;
        end
        planned.load = 1'b0;
        planned.value = '0;
        foreach (plan[n]) begin
          if (c == LoadRdClock + plan[n].delta) begin
            longint unsigned base;
            base = 8 * (first_clock + longint'(c));
            planned.load = 1'b1;
            planned.value = (base + running) & TsMask;
            if (!plan[n].keep) planned.value = (planned.value + latency_load_jump(k, n)) & TsMask;
            running = (planned.value - base) & TsMask;
            load_clock.push_back(first_clock + longint'(c));
          end
        end
        bundle_queue.push_back(bundle);
        load_queue.push_back(planned);
      end
      repeat (80) @(posedge clk);

      act = latency_find_sample(viol.subch, CmdAct, 0, viol.bg, viol.bank, start);
      rd = latency_find_sample(viol.subch, CmdRd, 0, viol.bg, viol.bank, start);
      check(act >= 0 && rd >= 0, $sformatf("pair %0d: the ACT or the RD was never sampled", k));
      if (act >= 0 && rd >= 0) begin
        check(latency_sampled[act].cycle == first_clock + LoadActClock &&
                latency_sampled[rd].cycle == first_clock + LoadRdClock,
              $sformatf("pair %0d: ACT sampled at clock %0d and RD at %0d, planned %0d and %0d", k,
                        latency_sampled[act].cycle, latency_sampled[rd].cycle, first_clock + LoadActClock,
                        first_clock + LoadRdClock));
        viol.second_ts = latency_sampled[rd].ts;
        viol.second_cycle = latency_sampled[rd].cycle;
        // the ACT's timestamp in the RD's base
        viol.first_ts = (viol.second_ts - 8 * (latency_sampled[rd].cycle - latency_sampled[act].cycle)) & TsMask;
        expected.push_back(viol);
      end

      // every load in its clock, and the offset they leave
      check(latency_load_cycles.size() == loads_before + load_clock.size(),
            $sformatf("pair %0d: %0d loads applied, %0d planned", k, latency_load_cycles.size() - loads_before,
                      load_clock.size()));
      foreach (load_clock[n]) begin
        if (loads_before + n < latency_load_cycles.size()) begin
          check(latency_load_cycles[loads_before + n] == load_clock[n],
                $sformatf("pair %0d: load %0d applied at clock %0d, planned %0d", k, n,
                          latency_load_cycles[loads_before + n], load_clock[n]));
        end
      end
      loads_before = latency_load_cycles.size();
      check(offset == running, $sformatf("pair %0d: offset 0x%0h after the loads, planned 0x%0h", k, offset, running));
      $display("pair %0d: subch %0d, loads %s clocks from the RD's tap clock, straddle %0d", k, viol.subch, text,
               viol.straddle);
    end

    latency_on = 1'b0;
    worst = latency_match(expected, "pair", index_of);
    if (worst >= 0) begin
      $display("violation latency: %0d clocks from the sampling edge to the line write, the largest of %0d pairs%s",
               worst, expected.size(), mode);
      foreach (expected[e]) begin
        if (index_of[e] >= 0 &&
            int'(latency_written[longint'(index_of[e])].cycle - expected[e].second_cycle) == worst) begin
          $display("largest latency with loads %s clocks from the RD's tap clock (pair %0d)", plan_text[e], e);
        end
      end
    end
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountViolations) == longint'(plans.size()),
          $sformatf("%0d violation records decoded, expected %0d", pd_dpi_dec_count(mon_dec, CountViolations),
                    plans.size()));
    check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == longint'(loads_before),
          $sformatf("%0d time-load records decoded, %0d loads applied", pd_dpi_dec_count(mon_dec, CountTimeLoads),
                    loads_before));
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
    check(pd_dpi_dec_count(buf_dec, CountViolations) == longint'(plans.size()),
          $sformatf("%0d violation records read back over APB, expected %0d", pd_dpi_dec_count(buf_dec, CountViolations),
                    plans.size()));
  endtask

  // Refresh runs on subchannel 0 whose members break tRFC against the member before, codec on, while ACTs of
  // subchannel 1 flow. Groups of three REFab 64 CK apart, each followed by a load from the last member's tap
  // clock to 6 clocks after it, keeping and moving the offset. A load closes the open run, so the run's record
  // and the load's record are written around the last member's violation, whose record must still reach the
  // buffer within the latency target.
  task automatic run_codec_run_load();
    expected_viol_t expected [$];
    int index_of [$];
    int member_clock [$];
    int load_clock [$];
    bit load_keep [$];
    int load_delta [$];
    longint unsigned member_ts [$];
    longint unsigned first_clock;
    longint unsigned running;
    longint unsigned start;
    longint unsigned runs;
    int groups;
    int clocks;
    int run_length;
    int worst;
    check(codec_on, "the run load test needs +codec and a build with the codec");
    check(NumSubch > 1, "the run load test needs two subchannels");
    groups = 14;
    clocks = groups * RunLoadGroup + 8;
    for (int g = 0; g < groups; g++) begin
      for (int m = 0; m < RunLoadMembers; m++) member_clock.push_back(g * RunLoadGroup + m * RunLoadSpacing);
      load_delta.push_back(g / 2);
      load_keep.push_back(g % 2 == 0);
      load_clock.push_back(g * RunLoadGroup + (RunLoadMembers - 1) * RunLoadSpacing + g / 2);
    end

    latency_timing_clear();
    apb_write(RegTiming0 + 16'(4 * TimingRfc), 32'd4000);
    apb_write(RegTiming0 + 16'(4 * TimingRefPullin), 32'hFFFF);
    apb_write(RegRuleEnableLo, 32'h1 << RuleRfc);
    apb_write(RegRuleEnableHi, 32'h0);
    latency_begin();
    begin_capture(32'h1 << CtrlChecker);
    latency_on = 1'b1;
    quiet(64);

    // members at phase 1, ACTs of rank 1 on subchannel 1 at phase 5 every 4 clocks
    start = cycle;
    @(negedge clk);
    first_clock = cycle + 1;
    running = offset;
    for (int c = 0; c < clocks; c++) begin
      bundle_t bundle;
      planned_load_t planned;
      bundle = '0;
      foreach (member_clock[m]) begin
        if (c == member_clock[m]) bundle[0][1] = refresh_slot(CmdRefAb, 0, 0, 0);
      end
      if (c % 4 == 0) begin
        bundle[1][5] = refresh_slot(CmdAct, 1, c % int'(Cfg.NumBankGroups), 0);
        bundle[1][5].addr = pd_addr_t'($urandom_range(18'h3FFFF));
      end
      planned.load = 1'b0;
      planned.value = '0;
      foreach (load_clock[g]) begin
        if (c == load_clock[g]) begin
          longint unsigned base;
          base = 8 * (first_clock + longint'(c));
          planned.load = 1'b1;
          planned.value = (base + running) & TsMask;
          if (!load_keep[g]) planned.value = (planned.value + latency_load_jump(g, 0)) & TsMask;
          running = (planned.value - base) & TsMask;
        end
      end
      bundle_queue.push_back(bundle);
      load_queue.push_back(planned);
    end
    wait_bundles();
    repeat (80) @(posedge clk);

    // loads in their clocks
    check(latency_load_cycles.size() == load_clock.size(),
          $sformatf("%0d loads applied, %0d planned", latency_load_cycles.size(), load_clock.size()));
    foreach (load_clock[g]) begin
      if (g < latency_load_cycles.size()) begin
        check(latency_load_cycles[g] == first_clock + longint'(load_clock[g]),
              $sformatf("group %0d: load applied at clock %0d, planned %0d", g, latency_load_cycles[g],
                        first_clock + longint'(load_clock[g])));
      end
    end
    check(offset == running, $sformatf("offset 0x%0h after the loads, planned 0x%0h", offset, running));

    // every member after the first is the later command of a violation
    for (int m = 0; m < member_clock.size(); m++) begin
      int found;
      found = latency_find_sample(0, CmdRefAb, 0, 0, 0, start);
      check(found >= 0 && latency_sampled[found].cycle == first_clock + longint'(member_clock[m]),
            $sformatf("member %0d not sampled at clock %0d", m, first_clock + longint'(member_clock[m])));
      if (found < 0) break;
      member_ts.push_back(latency_sampled[found].ts);
      if (m > 0) begin
        expected_viol_t viol;
        viol.subch = 0;
        viol.rule = RuleRfc;
        viol.rank = 0;
        viol.bg = 0;
        viol.bank = 0;
        viol.first_cmd = CmdRefAb;
        viol.second_cmd = CmdRefAb;
        viol.second_ts = latency_sampled[found].ts;
        viol.first_ts = (viol.second_ts - 8 * longint'(member_clock[m] - member_clock[m-1])) & TsMask;
        viol.second_cycle = latency_sampled[found].cycle;
        viol.programmed = 4000;
        viol.straddle = 1'b0;
        foreach (load_clock[g]) begin
          if (load_clock[g] > member_clock[m-1] && load_clock[g] <= member_clock[m]) viol.straddle = 1'b1;
        end
        expected.push_back(viol);
      end
      start = latency_sampled[found].cycle + 1;
    end

    latency_on = 1'b0;
    worst = latency_match(expected, "violation", index_of);
    if (worst >= 0) begin
      $display("violation latency: %0d clocks, the largest of %0d run members, codec on, a load 0 to 6 clocks after every third member",
               worst, expected.size());
      foreach (expected[e]) begin
        int m;
        m = e + 1;
        if (index_of[e] >= 0 &&
            int'(latency_written[longint'(index_of[e])].cycle - expected[e].second_cycle) == worst) begin
          $display("largest latency at member %0d of group %0d, whose load is %0d clocks after the group's last member",
                   m % RunLoadMembers, m / RunLoadMembers, load_delta[m / RunLoadMembers]);
        end
      end
    end
    end_capture();
    check_capture_registers();
    apb_write(RegRuleEnableLo, 32'hFFFF_FFFF);
    apb_write(RegRuleEnableHi, 32'hFFFF_FFFF);

    // a load between two members splits their run, and a run of one member is a command record
    runs = 0;
    run_length = 1;
    for (int m = 1; m <= member_clock.size(); m++) begin
      bit split;
      split = (m == member_clock.size()) || run_length == 17;
      if (!split) begin
        foreach (load_clock[g]) begin
          if (load_clock[g] > member_clock[m-1] && load_clock[g] <= member_clock[m]) split = 1'b1;
        end
      end
      if (split) begin
        if (run_length > 1) runs++;
        run_length = 1;
      end else begin
        run_length++;
      end
    end
    expect_runs(runs, "split by loads");
    check(pd_dpi_dec_count(mon_dec, CountViolations) == longint'(expected.size()),
          $sformatf("%0d violation records decoded, expected %0d", pd_dpi_dec_count(mon_dec, CountViolations),
                    expected.size()));
    check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == longint'(load_clock.size()),
          $sformatf("%0d time-load records decoded, %0d loads applied", pd_dpi_dec_count(mon_dec, CountTimeLoads),
                    load_clock.size()));
  endtask
