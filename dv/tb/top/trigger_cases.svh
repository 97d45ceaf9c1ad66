  // sequencer cases where a step meets a disarm, a write, a timeout or a late event

  // trig_i by clock, pushed at a falling edge together with the bundles so that both reach one step
  bit trig_in_plan [$];

  always @(posedge clk) begin
    if (trig_in_plan.size() > 0) trig_in <= trig_in_plan.pop_front();
  end

  // taps with a command at phase 7, for the arming write's own step
  bit tap_phase7 [longint unsigned];

  always @(posedge clk) begin
    if (rst_ni && trig_model != null) begin
      bit seen;
      seen = 1'b0;
      for (int s = 0; s < NumSubch; s++) seen |= tap[s][7].valid;
      tap_phase7[cycle] = seen;
    end
  end

  // a model record of the given state, branch and tap clock, with the timestamp of the given internal time
  function automatic bit trig_expected_record(int state, int branch, longint unsigned tap_clock,
                                              longint unsigned itime);
    foreach (trig_expected[i]) begin
      if (trig_expected[i].state == state && trig_expected[i].branch == branch &&
          trig_expected[i].tap_clock == tap_clock && trig_expected[i].ts == ((itime + offset) & TsMask)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int trig_expected_branches(int branch);
    int count;
    count = 0;
    foreach (trig_expected[i]) begin
      if (trig_expected[i].branch == branch) count++;
    end
    return count;
  endfunction

  // state and counts after each case, then back to checking trig_o
  task automatic trig_settle();
    trig_finish();
    trig_check_on = 1'b1;
  endtask

  // disarm at once, with no wait after the write
  task automatic trig_disarm_now();
    apb_write(TrigBase + 16'(SeqCtrl), 32'h0);
    trig_disarm_step = apb_done_cycle + 1;
  endtask

  // Fires, records and both counter modes in every step of an ACT stream: ACTs at phases 1 and 5 of
  // subchannel 0 and a PREpb at phase 4 of the last subchannel
  task automatic trig_flight_program();
    trig_comparator(0, CmdAct, -1, -1);
    trig_comparator(1, CmdPrePb, -1, -1);
    trig_write(CounterCfg0, 0);
    trig_write(CounterCfg0 + 4, 'h100);
    trig_branch(0, 0, 1, CondComparator, 0, ActionFire | ActionRecord | ('h3 << 8) | 1);
    trig_branch(1, 0, 1, CondComparator, 2, ActionRecord | 2);
    trig_branch(1, 1, 2, CondComparator, 0, ActionFire | 1);
    trig_branch(2, 0, 2, CondComparator, 0, ActionRecord | ('h1 << 12) | 3);
    trig_timeout(2, 3, ActionFire | 0);
    trig_branch(3, 0, 1, CondComparator, 3, ActionFire | ActionRecord | ('h2 << 16) | ('h1 << 8) | 0);
  endtask

  // the same registers with other values, written right after a disarm
  task automatic trig_flight_reprogram();
    trig_write(State0 + 'hC, ActionRecord | 2);
    trig_write(Comparator0 + 'hC, CmdPrePb);
    trig_write(CounterCfg0, 1);
    trig_write(State0 + 64 + 'h8, 5);
    trig_write(State0 + 64 * 3 + 'hC, ActionFire | 1);
    trig_write(State0 + 64 * 2 + 'h20, 1);
  endtask

  // A disarm at every clock from before the first step of an ACT stream to after trig_o of its last step. The
  // disarm stands alone (mode 0), and with +flight_reprogram is followed at once by writes to the
  // configuration (mode 1), or by two writes and a new arming while the steps from before the disarm are
  // still in flight (mode 2). Without it, arming follows at random points of dense traffic, where the
  // write's own step often holds a command at phase 7 that the first armed step would fire on.
  task automatic run_trig_in_flight();
    bundle_t bundle;
    int arm_steps_phase7;
    int errors_before;
    int failing [3];
    longint unsigned first_step;
    longint unsigned disarm_step;
    longint unsigned stream_step;
    longint unsigned fires;
    bit reprogram;
    reprogram = $test$plusargs("flight_reprogram");
    traffic = TrafficIdle;
    trig_begin();
    begin_capture(32'h0);
    trig_program_clear();

    failing = '{0, 0, 0};
    for (int mode = reprogram ? 1 : 0; mode < (reprogram ? 3 : 1); mode++) begin
      for (int delay = 0; delay <= TrigOutSpec + 4; delay++) begin
        errors_before = errors;
        trig_flight_program();
        trig_write(SeqFires, 0);
        trig_write(SeqRecordsLost, 0);
        trig_arm();
        first_step = trig_arm_step;
        @(negedge clk);
        bundle = trig_bundle(CmdAct, 1, CmdPrePb, 4);
        bundle[0][5] = make_slot(CmdAct);
        bundle[0][5].rank = '0;
        for (int i = 0; i < 6; i++) bundle_queue.push_back(bundle);
        stream_step = cycle + 1 + StepLag;
        repeat (delay) @(posedge clk);
        trig_disarm_now();
        disarm_step = trig_disarm_step;
        if (mode == 1) begin
          trig_flight_reprogram();
        end else if (mode == 2) begin
          trig_write(State0 + 'hC, ActionRecord | 2);
          trig_write(Comparator0 + 'hC, CmdPrePb);
          trig_arm();
          while (bundle_queue.size() > 0) @(posedge clk);
          trig_send(trig_bundle(CmdPrePb, 2, CmdPrePb, 6), 3);
          trig_disarm_now();
        end
        while (bundle_queue.size() > 0) @(posedge clk);
        trig_settle();
        $display("in flight: mode %0d, delay %0d, armed from step %0d, ACT steps %0d to %0d, disarmed from step %0d: %0d errors",
                 mode, delay, first_step, stream_step, stream_step + 5, disarm_step, errors - errors_before);
        if (errors != errors_before) failing[mode]++;
      end
    end
    if (reprogram) begin
      $display("in flight: failing delays %0d with writes, %0d with writes and arming, of %0d each", failing[1],
               failing[2], TrigOutSpec + 5);
    end else begin
      $display("in flight: failing delays %0d of %0d", failing[0], TrigOutSpec + 5);
    end
    check(trig_expected.size() > 30, $sformatf("the disarm cases left only %0d records in the model",
                                               trig_expected.size()));
    if (reprogram) begin
      trig_check_on = 1'b0;
      end_capture();
      trig_compare_records();
      return;
    end

    trig_write(Comparator0 + 'h0, 0);
    trig_write(Comparator0 + 'hC, 0);
    trig_write(Comparator0 + 'h4, 7 << 15);
    trig_write(Comparator0 + 'h10, int'((7 + offset) % 8) << 15);
    trig_write(Comparator0 + 'h18, 'h8);
    for (int s = 0; s < 4; s++) begin
      for (int w = 0; w < 10; w++) trig_write(State0 + 64 * s + 4 * w, 0);
    end
    trig_branch(0, 0, 1, CondComparator, 0, ActionFire | 1);
    traffic = TrafficRandom;
    density = 500;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    arm_steps_phase7 = 0;
    fires = trig_fired_steps;
    for (int round = 0; round < 80; round++) begin
      repeat ($urandom_range(6)) @(posedge clk);
      trig_arm();
      // the step of the write's clock holds the tap of two clocks before it
      if (tap_phase7.exists(apb_done_cycle - StepLag) && tap_phase7[apb_done_cycle-StepLag]) arm_steps_phase7++;
      repeat ($urandom_range(12, 2)) @(posedge clk);
      trig_disarm();
    end
    traffic = TrafficIdle;
    trig_settle();
    $display("arming in traffic: %0d of 80 arming writes had a command at phase 7 in their own step, %0d fires",
             arm_steps_phase7, trig_fired_steps - fires);
    check(arm_steps_phase7 >= 10, $sformatf("only %0d arming steps held a command at phase 7", arm_steps_phase7));

    trig_check_on = 1'b0;
    end_capture();
    trig_compare_records();
  endtask

  // A branch in the step in which the timeout of a state entered by a branch expires. State 1 is entered in
  // the step of a PREpb and times out after Timeout steps; its branch 0 holds on an ACT k tap clocks after the
  // PREpb (phase 5 or 7) or on trig_i of that tap clock (a clock condition, taken on the clock slot).
  task automatic run_trig_timeout_branch();
    localparam int Timeout = 5;
    longint unsigned entry_tap;
    longint unsigned branch_tap;
    longint unsigned expire_tap;
    longint unsigned branch_itime;
    bundle_t bundle;
    int phase;
    traffic = TrafficIdle;
    trig_begin();
    begin_capture(32'h0);
    trig_program_clear();
    trig_comparator(0, CmdAct, -1, -1);
    trig_comparator(1, CmdPrePb, -1, -1);
    trig_branch(0, 0, 2, CondComparator, 0, ActionRecord | 1);
    trig_timeout(1, Timeout, ActionFire | ActionRecord | 2);

    for (int variant = 0; variant < 3; variant++) begin
      phase = (variant == 1) ? 7 : 5;
      if (variant == 2) trig_branch(1, 0, 0, CondExternal, 0, ActionRecord | 3);
      else trig_branch(1, 0, 1, CondComparator, 0, ActionRecord | 3);
      for (int k = Timeout - 1; k <= Timeout + 1; k++) begin
        trig_arm();
        @(negedge clk);
        entry_tap = cycle + 1;
        branch_tap = entry_tap + longint'(k);
        expire_tap = entry_tap + longint'(Timeout);
        bundle_queue.push_back(trig_bundle(CmdPrePb, 0, 0, 0));
        trig_in_plan.push_back(1'b0);
        for (int i = 1; i < k + 12; i++) begin
          bundle = '0;
          if (i == k && variant < 2) begin
            bundle[0][phase] = make_slot(CmdAct);
            bundle[0][phase].rank = '0;
          end
          bundle_queue.push_back(bundle);
          trig_in_plan.push_back(i == k && variant == 2);
        end
        while (bundle_queue.size() > 0) @(posedge clk);
        repeat (4) @(posedge clk);
        trig_disarm();

        // what the specification gives, against the model's records
        branch_itime = 8 * branch_tap + longint'((variant == 2) ? 7 : phase);
        check(trig_expected_record(0, 0, entry_tap, 8 * entry_tap),
              $sformatf("variant %0d, branch %0d steps after entry: model took no branch into state 1 at tap clock %0d",
                        variant, k, entry_tap));
        if (k <= Timeout) begin
          check(trig_expected_record(1, 0, branch_tap, branch_itime),
                $sformatf("variant %0d: model took no branch %0d steps after entry (timeout %0d)", variant, k,
                          Timeout));
          check(!trig_expected_record(1, 2, expire_tap, 8 * expire_tap + 7),
                $sformatf("variant %0d: model took the timeout with the branch %0d steps after entry", variant, k));
        end else begin
          check(trig_expected_record(1, 2, expire_tap, 8 * expire_tap + 7),
                $sformatf("variant %0d: model took no timeout %0d steps after entry", variant, Timeout));
          check(!trig_expected_record(1, 0, branch_tap, branch_itime),
                $sformatf("variant %0d: model took the branch after the timeout", variant));
        end
        trig_settle();
      end
    end
    check(trig_expected_branches(2) == 3, $sformatf("%0d timeouts in the model, expected 3",
                                                   trig_expected_branches(2)));
    trig_check_on = 1'b0;
    end_capture();
    trig_compare_records();
  endtask

  // Software triggers while the sequencer fires on an ACT at phase 0 of every clock, so that one of its
  // records reaches the side queue in the same clock as each software record, and one has its internal time.
  task automatic run_trig_soft_seq();
    logic [31:0] trig_count;
    logic [31:0] trig_line;
    longint unsigned sw_cycle;
    longint unsigned sw_ts;
    longint unsigned first_ts;
    traffic = TrafficIdle;
    trig_begin();
    begin_capture(32'h0);
    trig_program_clear();
    trig_comparator(0, CmdAct, -1, -1);
    trig_branch(0, 0, 1, CondComparator, 0, ActionFire | 0);
    @(negedge clk);
    for (int i = 0; i < 48; i++) bundle_queue.push_back(trig_bundle(CmdAct, 0, 0, 0));
    repeat (4) @(posedge clk);
    trig_arm();
    for (int i = 0; i < 4; i++) begin
      repeat (2 + i) @(posedge clk);
      apb_write(RegSwTrigger, 32'h1);
      sw_cycle = apb_done_cycle;
      sw_ts = (8 * sw_cycle + offset) & TsMask;
      pd_dpi_sb_trigger(sb, 8 * sw_cycle, sw_ts, 0);
      if (i == 0) first_ts = sw_ts;
    end
    while (bundle_queue.size() > 0) @(posedge clk);
    repeat (12) @(posedge clk);
    trig_finish();
    check(trig_fired_steps >= 40, $sformatf("the sequencer fired in only %0d steps", trig_fired_steps));
    drain();
    apb_read(RegTrigCount, trig_count);
    apb_read(RegTrigLine, trig_line);
    end_capture();
    trig_scan_records(trig_count, trig_line, 1'b1, first_ts);
  endtask

  // Violation events through the timing model. The checker lets at most six events of a subchannel leave in a
  // clock, in internal-time order with a postponement report after a command of its own CK, and passes the
  // rest to later clocks ahead of their own events. Events that leave on time are given to the sequencer's
  // model, and late ones are only counted.
  typedef struct {
    longint unsigned itime;
    bit timed;
    int rule;
    longint unsigned bits;
  } late_event_t;

  int late_tm = -1;
  late_event_t late_backlog [NumSubch][$];
  longint unsigned late_events;
  longint unsigned late_last_itime;
  int late_clock_events [longint unsigned];

  always @(posedge clk) begin
    if (rst_ni && late_tm >= 0) late_clock();
  end

  function automatic void late_clock();
    late_event_t own [NumSubch][$];
    tm_feed_clock(late_tm, 8 * cycle);
    for (int i = 0; i < pd_checker_model_pkg::pdtm_event_count(late_tm); i++) begin
      int subch;
      int lane;
      int rule;
      longint others;
      int rank;
      int group;
      int bank;
      int first_cmd;
      int second_cmd;
      longint first_itime;
      longint second_itime;
      longint first_ts;
      longint second_ts;
      int straddle;
      int measured;
      int programmed;
      late_event_t event_now;
      int at;
      pd_checker_model_pkg::pdtm_event(late_tm, i, subch, lane, rule, others, rank, group, bank, first_cmd,
                                       second_cmd, first_itime, second_itime, first_ts, second_ts, straddle,
                                       measured, programmed);
      event_now.itime = longint'(second_itime);
      event_now.timed = second_cmd == 0;
      event_now.rule = rule;
      event_now.bits = (64'h1 << rule) | 64'(others);
      at = own[subch].size();
      while (at > 0 && (own[subch][at-1].itime > event_now.itime ||
                        (own[subch][at-1].itime == event_now.itime && own[subch][at-1].timed && !event_now.timed))) begin
        at--;
      end
      own[subch].insert(at, event_now);
    end
    for (int s = 0; s < NumSubch; s++) begin
      int room;
      room = 6;
      if (s == 0 && own[s].size() > 0) late_clock_events[cycle] = own[s].size();
      while (room > 0 && late_backlog[s].size() > 0) begin
        void'(late_backlog[s].pop_front());
        room--;
      end
      for (int i = 0; i < own[s].size(); i++) begin
        if (room > 0) begin
          room--;
          if (!own[s][i].timed) begin
            longint unsigned key;
            key = 8 * own[s][i].itime + longint'(s);
            trig_violations[key] = (trig_violations.exists(key) ? trig_violations[key] : 64'h0) | own[s][i].bits;
          end
        end else begin
          late_backlog[s].push_back(own[s][i]);
          late_events++;
          late_last_itime = own[s][i].itime;
        end
      end
    end
  endfunction

  // Five tRAS violations on subchannel 0 at phases 3 to 7 of tap clock late_tap, behind the postponement
  // reports of ranks 0 and 1 at phases 0 and 2, so the PREpb at phase 7 makes the seventh event of the clock.
  // The refreshes lie two tREFI before, with the postponement limit at one and no pull-in.
  task automatic trig_late_stimulus(input int refi, output longint unsigned late_tap);
    bundle_t bundle;
    longint unsigned refresh_tap;
    @(negedge clk);
    refresh_tap = cycle + 2;
    late_tap = refresh_tap + longint'(2 * refi / 8);
    bundle = '0;
    bundle[0][0] = make_slot(CmdPreAb);
    bundle[0][0].rank = '0;
    bundle[0][2] = make_slot(CmdPreAb);
    bundle[0][2].rank = pd_rank_t'(1);
    bundle_queue.push_back(bundle);
    bundle = '0;
    bundle[0][0] = make_slot(CmdRefAb);
    bundle[0][0].rank = '0;
    bundle[0][2] = make_slot(CmdRefAb);
    bundle[0][2].rank = pd_rank_t'(1);
    bundle_queue.push_back(bundle);
    for (longint unsigned t = refresh_tap + 1; t < late_tap + 12; t++) begin
      bundle = '0;
      if (t == late_tap - 2) begin
        for (int b = 0; b < 4; b++) begin
          bundle[0][2*b] = make_slot(CmdAct);
          bundle[0][2*b].rank = '0;
          bundle[0][2*b].bg = pd_bg_t'(b);
          bundle[0][2*b].bank = pd_bank_t'(2);
        end
      end else if (t == late_tap - 1) begin
        bundle[0][0] = make_slot(CmdAct);
        bundle[0][0].rank = '0;
        bundle[0][0].bg = '0;
        bundle[0][0].bank = pd_bank_t'(3);
      end else if (t == late_tap) begin
        for (int b = 0; b < 5; b++) begin
          bundle[0][3+b] = make_slot(CmdPrePb);
          bundle[0][3+b].addr = '0;
          bundle[0][3+b].rank = '0;
          bundle[0][3+b].bg = pd_bg_t'(b % 4);
          bundle[0][3+b].bank = pd_bank_t'((b < 4) ? 2 : 3);
        end
      end else if (t == late_tap + 1) begin
        bundle[0][0] = make_slot(CmdPrePb);
        bundle[0][0].addr = '0;
        bundle[0][0].rank = pd_rank_t'(1);
        bundle[0][0].bg = '0;
        bundle[0][0].bank = '0;
      end
      bundle_queue.push_back(bundle);
    end
    while (bundle_queue.size() > 0) @(posedge clk);
  endtask

  // A clock of seven violation events on one subchannel, whose last is passed to the next clock and is not
  // seen by the sequencer, and then four tRCD violations of one subchannel in one clock on subchannel 0 and
  // on the last subchannel.
  task automatic run_trig_viol_late();
    localparam int Refi = 256;
    pd_timing_t timing;
    longint unsigned rules;
    longint unsigned late_tap;
    longint unsigned fires;
    traffic = TrafficIdle;
    trig_begin();
    if (!Cfg.HasChecker || Cfg.NumRanks < 2) begin
      check(1'b0, "the test needs the checker and two ranks");
      return;
    end
    timing = '0;
    timing[T_RAS] = 16'd40;
    timing[T_RCD] = 16'd40;
    timing[T_REFI] = 16'(Refi);
    timing[T_REF_POSTPONE] = 16'd1;
    timing[T_REF_PULLIN] = 16'd0;
    rules = (64'h1 << R_RAS) | (64'h1 << R_REF_POSTPONE) | (64'h1 << R_RCD);
    program_timing(timing);
    apb_write(RegRuleEnableLo, rules[31:0]);
    apb_write(RegRuleEnableHi, rules[63:32]);
    late_tm = pd_checker_model_pkg::pdtm_new(NumSubch, int'(Cfg.NumRanks), int'(Cfg.NumBankGroups),
                                             int'(Cfg.NumBanksPerGroup), TsWidth);
    for (int n = 0; n < NumTimingRegs; n++) pd_checker_model_pkg::pdtm_set_timing(late_tm, n, int'(timing[n]));
    pd_checker_model_pkg::pdtm_set_rule_enable(late_tm, longint'(rules));
    pd_checker_model_pkg::pdtm_set_enable(late_tm, 0);
    begin_capture(32'h1 << CtrlChecker);
    pd_checker_model_pkg::pdtm_set_enable(late_tm, 1);

    // four seen events take state 0 to 1 at the PREpb of phase 6; the late event would fire at phase 7 or on
    // the PREpb of the next clock
    trig_program_clear();
    trig_comparator(1, CmdPrePb, -1, -1);
    trig_write(ViolSel0, 1 << R_RAS);
    trig_branch(0, 0, 0, CondViolation, 4, ActionRecord | 1);
    trig_branch(1, 0, 0, CondViolation, 0, ActionFire | ActionRecord | 2);
    trig_branch(1, 1, 2, CondComparator, 0, ActionRecord | 3);
    trig_branch(3, 0, 0, CondViolation, 0, ActionFire | 0);
    trig_branch(3, 1, 2, CondComparator, 0, ActionRecord | 4);
    trig_arm();
    trig_late_stimulus(Refi, late_tap);
    repeat (12) @(posedge clk);
    $display("late events: %0d passed to a later clock, the last at internal time %0d; %0d events of subchannel 0 in tap clock %0d",
             late_events, late_last_itime, late_clock_events.exists(late_tap) ? late_clock_events[late_tap] : 0,
             late_tap);
    check(late_clock_events.exists(late_tap) && late_clock_events[late_tap] == 7,
          $sformatf("the timing model gives %0d events of subchannel 0 in tap clock %0d, expected 7",
                    late_clock_events.exists(late_tap) ? late_clock_events[late_tap] : 0, late_tap));
    check(late_events == 1 && late_last_itime == 8 * late_tap + 7,
          $sformatf("%0d late events, the last at %0d, expected one at %0d", late_events, late_last_itime,
                    8 * late_tap + 7));
    check(pd_dpi_trig_state(trig_model) == 4, $sformatf("model in state %0d after the late event, expected 4",
                                                         pd_dpi_trig_state(trig_model)));
    check(trig_fired_steps == 0, "the model fired on the late event");
    trig_settle();

    // several violations of one subchannel in one clock: the third fires and the fourth records
    trig_program_clear();
    trig_comparator(0, CmdRd, -1, -1);
    trig_write(ViolSel0 + 8, 1 << RuleRcd);
    trig_branch(0, 0, 1, CondComparator | CondViolation | (1 << 2), 3, ActionFire | 1);
    trig_branch(1, 0, 0, CondViolation | (1 << 2), 0, ActionRecord | 0);
    fires = trig_fired_steps;
    trig_arm();
    trig_rcd_burst(0, 1'b0, 12);
    trig_rcd_burst(NumSubch - 1, 1'b1, 12);
    trig_settle();
    check(trig_fired_steps == fires + 2, $sformatf("the model fired in %0d steps on two bursts, expected 2",
                                                  trig_fired_steps - fires));

    trig_check_on = 1'b0;
    apb_write(RegRuleEnableLo, 32'hFFFF_FFFF);
    apb_write(RegRuleEnableHi, 32'h0000_07FF);
    late_tm = -1;
    end_capture();
    trig_compare_records();
  endtask

  // A subchannel's commands of one tap clock leave the skid buffer over two clocks: six to eight PREpbs of
  // subchannel 0 at phases 0 up, and a PREpb of the last subchannel at phase 5, 6 or 7. State 0 records at the
  // last subchannel's PREpb, which is taken in the first step, and state 1 fires at the next PREpb of
  // subchannel 0, the first of those taken in the step after, whose internal time is lower. ACTs of the next
  // tap clock leave in that second step behind the late PREpbs.
  task automatic run_trig_step_order();
    bundle_t burst;
    bundle_t next;
    int keyed;
    traffic = TrafficIdle;
    trig_begin();
    trig_order_check = 1'b1;
    trig_late_records = 0;
    begin_capture(32'h0);
    trig_program_clear();
    trig_comparator(0, CmdPrePb, -1, NumSubch - 1);
    trig_comparator(1, CmdPrePb, -1, 0);
    trig_branch(0, 0, 1, CondComparator, 0, ActionRecord | 1);
    trig_branch(1, 0, 2, CondComparator, 0, ActionFire | ActionRecord | 0);
    trig_arm();
    for (int round = 0; round < 9; round++) begin
      burst = '0;
      for (int p = 0; p < 6 + round % 3; p++) burst[0][p] = make_slot(CmdPrePb);
      burst[NumSubch-1][5+round/3] = make_slot(CmdPrePb);
      next = '0;
      next[0][2] = make_slot(CmdAct);
      next[NumSubch-1][0] = make_slot(CmdAct);
      @(negedge clk);
      bundle_queue.push_back(burst);
      bundle_queue.push_back(next);
      repeat (20) bundle_queue.push_back('0);
      while (bundle_queue.size() > 0) @(posedge clk);
    end
    trig_finish();
    keyed = 0;
    foreach (trig_expected[i]) begin
      if (trig_expected[i].key_ts != trig_expected[i].ts) keyed++;
    end
    $display("step order: %0d commands taken a step after their tap clock, %0d of %0d trigger records keyed above their own time",
             trig_late_records, keyed, trig_expected.size());
    check(trig_late_records >= 18, $sformatf("only %0d commands left the skid buffer a clock late",
                                             trig_late_records));
    check(keyed >= 6, $sformatf("only %0d trigger records keyed above their own time, expected 6", keyed));
    check(trig_expected.size() == 18, $sformatf("%0d trigger records in the model, expected 18",
                                                trig_expected.size()));
    end_capture();
    trig_compare_records();
    trig_order_check = 1'b0;
  endtask
