  // Violation-record latency, from the edge that samples the later command to
  // the edge that writes the line holding the last byte of its record. The
  // lines that reach the buffer are kept as written, and in every clock that
  // changes them the blocks that can hold new records are decoded again, raw
  // or coded, so a record counts as written once it decodes whole.
  localparam int RuleRfc = 10;
  localparam int TimingRfc = 21;
  localparam int TimingRefi = 24;
  localparam int TimingRefPullin = 26;

  typedef struct {
    int subch;
    int cmd;
    int rank;
    int bg;
    int bank;
    longint unsigned ts;
    longint unsigned cycle;
  } sampled_cmd_t;

  typedef struct {
    longint unsigned index;
    int rule;
    int subch;
    longint unsigned fields;
    longint unsigned first_ts;
    longint unsigned second_ts;
    longint unsigned spacing;
    longint unsigned cycle;
    longint unsigned line;
    longint unsigned seq;
    longint unsigned position;
    longint unsigned sync_cycle;
  } written_viol_t;

  // a violation the test expects, with the spacing and register value of its pair
  typedef struct {
    int subch;
    int rule;
    int rank;
    int bg;
    int bank;
    int first_cmd;
    int second_cmd;
    longint unsigned first_ts;
    longint unsigned second_ts;
    longint unsigned second_cycle;
    int programmed;
    bit straddle;
  } expected_viol_t;

  // a trigger record as written, with the clock of its line write
  typedef struct {
    longint unsigned index;
    int source;
    longint unsigned ts;
    longint unsigned cycle;
  } written_trig_t;

  bit latency_on;
  chandle latency_dec;
  line_t latency_lines [longint unsigned];
  longint unsigned latency_closed;
  longint unsigned latency_block;
  sampled_cmd_t latency_sampled [$];
  written_viol_t latency_written [longint unsigned];
  longint unsigned latency_sync_cycles [longint unsigned];
  written_trig_t latency_triggers [longint unsigned];
  longint unsigned latency_trig_rises [$];
  bit latency_trig_last;
  longint unsigned latency_load_cycles [$];

  always @(posedge clk) begin
    if (rst_ni && latency_on) begin
      longint unsigned base;
      longint unsigned stamp_offset;
      bit changed;
      base = 8 * cycle;
      // the time base's own process may or may not have applied this clock's load yet
      stamp_offset = systime_load ? ((systime - base) & TsMask) : offset;
      if (systime_load) latency_load_cycles.push_back(cycle);
      for (int s = 0; s < NumSubch; s++) begin
        for (int p = 0; p < 8; p++) begin
          if (tap[s][p].valid) begin
            latency_sampled.push_back('{subch: s, cmd: int'(tap[s][p].cmd), rank: int'(tap[s][p].rank),
                                        bg: int'(tap[s][p].bg), bank: int'(tap[s][p].bank),
                                        ts: (base + longint'(p) + stamp_offset) & TsMask, cycle: cycle});
          end
        end
      end

      changed = 1'b0;
      for (int i = 0; i < LinesPerClock; i++) begin
        if (dut.packer_lines[i].valid) begin
          latency_lines[latency_closed] = dut.packer_lines[i].data;
          latency_closed++;
          changed = 1'b1;
        end
      end
      if (dut.packer_open_line.valid) begin
        latency_lines[latency_closed] = dut.packer_open_line.data;
        changed = 1'b1;
      end
      if (changed) latency_scan();

      // trig_o as read here was driven at the edge before
      if (trig_out && !latency_trig_last) latency_trig_rises.push_back(cycle - 1);
      latency_trig_last = trig_out;
    end
  end

  // decodes from the first line of the block that was open in the clock before, which holds every record
  // placed since
  function automatic void latency_scan();
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    longint unsigned first;
    longint unsigned block_seq;
    longint unsigned block_count;
    first = latency_block * LinesPerBlock;
    block_seq = 0;
    block_count = 0;
    pd_dpi_dec_begin(latency_dec, int'(latency_block == 0), int'(capture_offset_known), capture_offset);
    if (latency_block == 0) pd_dpi_dec_reference(latency_dec, capture_reference);
    for (longint unsigned n = first; n < latency_closed; n++) begin
      void'(pd_dpi_dec_line(latency_dec, latency_lines[n]));
    end
    if (latency_lines.exists(latency_closed)) begin
      void'(pd_dpi_dec_tail(latency_dec, latency_lines[latency_closed]));
    end
    while (pd_dpi_dec_pop(latency_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindSync) begin
        block_seq = field_a;
        block_count = field_b;
        if (!latency_sync_cycles.exists(block_seq)) latency_sync_cycles[block_seq] = cycle;
      end
      if (kind == KindViolation && !latency_written.exists(index)) begin
        latency_written[index] = '{index: index, rule: int'(field_a[7:0]), subch: subch, fields: field_a,
                                   first_ts: field_b, second_ts: ts, spacing: field_c, cycle: cycle, line: line,
                                   seq: block_seq, position: index - block_count,
                                   sync_cycle: latency_sync_cycles[block_seq]};
      end
      if (kind == KindTrigger && !latency_triggers.exists(index)) begin
        latency_triggers[index] = '{index: index, source: int'(field_a[7:0]), ts: ts, cycle: cycle};
      end
    end
    latency_block = latency_closed / LinesPerBlock;
    for (longint unsigned n = first; n < latency_block * LinesPerBlock; n++) latency_lines.delete(n);
  endfunction

  task automatic latency_begin();
    if (latency_dec == null) begin
      latency_dec = pd_dpi_dec_new(null, NumSubch, TsWidth, "latency");
      pd_dpi_dec_verbose(latency_dec, -1);
    end
    pd_dpi_dec_codec(latency_dec, int'(codec_on));
    latency_lines.delete();
    latency_written.delete();
    latency_sync_cycles.delete();
    latency_triggers.delete();
    latency_trig_rises.delete();
    latency_trig_last = 1'b0;
    latency_sampled.delete();
    latency_load_cycles.delete();
    latency_closed = 0;
    latency_block = 0;
  endtask

  // the sampled command of a kind at a bank, the first one at or after a clock
  function automatic int latency_find_sample(int subch, int cmd, int rank, int bg, int bank,
                                             longint unsigned from_cycle);
    foreach (latency_sampled[i]) begin
      if (latency_sampled[i].subch == subch && latency_sampled[i].cmd == cmd && latency_sampled[i].rank == rank &&
          latency_sampled[i].bg == bg && latency_sampled[i].bank == bank && latency_sampled[i].cycle >= from_cycle)
      begin
        return i;
      end
    end
    return -1;
  endfunction

  // Finds the record of every expected violation among those written, checks its fields and returns the
  // largest latency, or -1 when a record is missing. A violation above the limit fails the test, unless bounded
  // is cleared for pairs behind a skid backlog, whose latency the specification does not bound.
  function automatic int latency_match(expected_viol_t expected[$], string what, output int index_of[$],
                                       input bit bounded = 1'b1);
    int worst;
    worst = 0;
    index_of.delete();
    foreach (expected[e]) begin
      bit found;
      found = 1'b0;
      foreach (latency_written[index]) begin
        written_viol_t got;
        got = latency_written[index];
        if (got.subch == expected[e].subch && got.rule == expected[e].rule &&
            got.second_ts == expected[e].second_ts && got.first_ts == expected[e].first_ts) begin
          int latency;
          found = 1'b1;
          index_of.push_back(int'(index));
          latency = int'(got.cycle - expected[e].second_cycle);
          check(got.fields[8] == expected[e].straddle && int'(got.fields[23:16]) == expected[e].rank &&
                  int'(got.fields[31:24]) == expected[e].bg && int'(got.fields[39:32]) == expected[e].bank &&
                  int'(got.fields[47:40]) == expected[e].first_cmd &&
                  int'(got.fields[55:48]) == expected[e].second_cmd,
                $sformatf("%s %0d: rank %0d bg %0d bank %0d commands %0d, %0d straddle %0d, expected %0d %0d %0d %0d, %0d straddle %0d",
                          what, e, got.fields[23:16], got.fields[31:24], got.fields[39:32], got.fields[47:40],
                          got.fields[55:48], got.fields[8], expected[e].rank, expected[e].bg, expected[e].bank,
                          expected[e].first_cmd, expected[e].second_cmd, expected[e].straddle));
          check(got.spacing[31:0] == 32'((expected[e].second_ts - expected[e].first_ts) & TsMask) &&
                  int'(got.spacing[63:32]) == expected[e].programmed,
                $sformatf("%s %0d: measured %0d programmed %0d, expected %0d and %0d", what, e, got.spacing[31:0],
                          got.spacing[63:32], (expected[e].second_ts - expected[e].first_ts) & TsMask,
                          expected[e].programmed));
          $display("%s %0d: subch %0d rule %0d, later command sampled at clock %0d, record %0d written at clock %0d, %0d clocks",
                   what, e, expected[e].subch, expected[e].rule, expected[e].second_cycle, index, got.cycle, latency);
          check(!bounded || latency <= ViolationLatencyLimit,
                $sformatf("%s %0d: violation latency %0d clocks, above %0d", what, e, latency, ViolationLatencyLimit));
          if (latency > worst) worst = latency;
          break;
        end
      end
      if (!found) begin
        check(1'b0, $sformatf("%s %0d: no record of rule %0d on subch %0d for the command at 0x%0h reached the buffer",
                              what, e, expected[e].rule, expected[e].subch, expected[e].second_ts));
        index_of.push_back(-1);
        worst = -1;
      end
    end
    check(latency_written.size() == expected.size(),
          $sformatf("%s: %0d violation records written, %0d expected", what, latency_written.size(), expected.size()));
    return worst;
  endfunction

  task automatic latency_timing_clear();
    for (int n = 0; n < NumTimingRegs; n++) begin
      apb_write(RegTiming0 + 16'(4 * n), 32'h0);
    end
  endtask

  // trig_o is high within 10 clocks of the edge that samples the command it fires on
  localparam int TrigOutLimit = 10;

  // The sequencer's model, fed by a timing model that mirrors the checker's settings of the pair tests, so
  // that trig_o is compared with the model in every clock.
  task automatic latency_arm_begin();
    check(Cfg.HasChecker, "the armed latency test needs the checker");
    trig_begin();
    apb_write(RegRuleEnableLo, 32'hFFFF_FFFF);
    apb_write(RegRuleEnableHi, 32'h0000_07FF);
    trig_tm = pd_checker_model_pkg::pdtm_new(NumSubch, int'(Cfg.NumRanks), int'(Cfg.NumBankGroups),
                                             int'(Cfg.NumBanksPerGroup), TsWidth);
    for (int n = 0; n < NumTimingRegs; n++) begin
      pd_checker_model_pkg::pdtm_set_timing(trig_tm, n, (n == TimingRcd) ? 100 : ((n == TimingRaaMmt) ? 'hFFFF : 0));
    end
    pd_checker_model_pkg::pdtm_set_rule_enable(trig_tm, longint'((64'h1 << NumRules) - 1));
    pd_checker_model_pkg::pdtm_set_enable(trig_tm, 0);
  endtask

  // state 0 takes a branch and stays in state 0 on every tRCD violation event. The branch fires and records,
  // or with +viol_armed_zero has an action word of zero (no fire, no record), or with +viol_armed_record only
  // records (a trigger record of source 2, no fire).
  task automatic latency_arm();
    int action;
    action = ActionFire | ActionRecord | 0;
    if ($test$plusargs("viol_armed_zero")) action = 0;
    if ($test$plusargs("viol_armed_record")) action = ActionRecord | 0;
    pd_checker_model_pkg::pdtm_set_enable(trig_tm, 1);
    trig_program_clear();
    trig_write(ViolSel0, 1 << RuleRcd);
    trig_branch(0, 0, 0, CondViolation, 0, action);
    trig_arm();
  endtask

  // With a branch that does not fire, trig_o never rises, and each violation has a trigger record of source 2
  // at its later command's timestamp when the branch records, and none when its action word is zero.
  function automatic void latency_trig_match_quiet(expected_viol_t expected[$], bit records);
    check(latency_trig_rises.size() == 0,
          $sformatf("trig_o rose %0d times with a branch that does not fire", latency_trig_rises.size()));
    if (!records) begin
      check(latency_triggers.size() == 0,
            $sformatf("%0d trigger records written with an action word of zero", latency_triggers.size()));
      return;
    end
    foreach (expected[e]) begin
      bit record_found;
      record_found = 1'b0;
      foreach (latency_triggers[index]) begin
        if (latency_triggers[index].ts == expected[e].second_ts) begin
          record_found = 1'b1;
          check(latency_triggers[index].source == 2,
                $sformatf("pair %0d: trigger record of source %0d, expected 2", e, latency_triggers[index].source));
          $display("pair %0d: trigger record %0d written at clock %0d, %0d clocks", e, index,
                   latency_triggers[index].cycle, latency_triggers[index].cycle - expected[e].second_cycle);
          break;
        end
      end
      check(record_found, $sformatf("pair %0d: no trigger record at 0x%0h reached the buffer", e,
                                    expected[e].second_ts));
    end
    check(latency_triggers.size() == expected.size(),
          $sformatf("%0d trigger records written, expected %0d", latency_triggers.size(), expected.size()));
  endfunction

  // The rise of trig_o and the trigger record of every expected violation. Returns the largest trig_o
  // latency, or -1 when a pair did not raise it.
  function automatic int latency_trig_match(expected_viol_t expected[$]);
    int worst;
    worst = 0;
    foreach (expected[e]) begin
      int latency;
      bit record_found;
      latency = -1;
      foreach (latency_trig_rises[r]) begin
        if (latency_trig_rises[r] >= expected[e].second_cycle && latency_trig_rises[r] < expected[e].second_cycle + 64)
        begin
          latency = int'(latency_trig_rises[r] - expected[e].second_cycle);
          break;
        end
      end
      if (latency < 0) begin
        check(1'b0, $sformatf("pair %0d: trig_o did not rise within 64 clocks of the later command", e));
        worst = -1;
      end else begin
        $display("pair %0d: trig_o rose at clock %0d, %0d clocks", e, expected[e].second_cycle + longint'(latency),
                 latency);
        check(latency <= TrigOutLimit,
              $sformatf("pair %0d: trigger-out latency %0d clocks, above %0d", e, latency, TrigOutLimit));
        if (worst >= 0 && latency > worst) worst = latency;
      end

      // the record's latency is shown, the specification sets no bound on it
      record_found = 1'b0;
      foreach (latency_triggers[index]) begin
        if (latency_triggers[index].ts == expected[e].second_ts) begin
          record_found = 1'b1;
          check(latency_triggers[index].source == 1,
                $sformatf("pair %0d: trigger record of source %0d, expected 1", e, latency_triggers[index].source));
          $display("pair %0d: trigger record %0d written at clock %0d, %0d clocks", e, index,
                   latency_triggers[index].cycle, latency_triggers[index].cycle - expected[e].second_cycle);
          break;
        end
      end
      check(record_found, $sformatf("pair %0d: no trigger record at 0x%0h reached the buffer", e,
                                    expected[e].second_ts));
    end
    check(latency_trig_rises.size() == expected.size(),
          $sformatf("trig_o rose %0d times, expected %0d", latency_trig_rises.size(), expected.size()));
    check(latency_triggers.size() == expected.size(),
          $sformatf("%0d trigger records written, expected %0d", latency_triggers.size(), expected.size()));
    return worst;
  endfunction

  // One ACT and a RD to its bank 16 CK later against a tRCD of 100, each pair alone in the pipeline. By
  // default the pairs take every subchannel in turn, at a different phase and bank each time.
  // +viol_armed: the sequencer fires and writes a trigger record on every pair's violation event.
  // +viol_armed_zero, +viol_armed_record: the sequencer is armed on every pair's violation event by a branch
  // whose action word is zero, or that only records; trig_o stays low and the sequencer fires no step.
  // +viol_other: every RD is on subchannel 0, with a PREpb of subchannel 1 in its tap clock, 3 CK earlier in
  // the first four pairs and at the same phase in the last four. A PREpb breaks no rule with these settings.
  // +viol_load: 20 pairs, each with one system-time load from 6 clocks before to 3 clocks after the RD's tap
  // clock, in turn a load that keeps the offset and one that moves it. A load after the ACT's clock and no later
  // than the RD's sets the straddle flag.
  task automatic run_viol_latency();
    expected_viol_t expected [$];
    int index_of [$];
    int pairs;
    int worst;
    int trig_worst;
    bit armed;
    bit quiet_arm;
    bit quiet_records;
    bit other;
    bit load;
    int load_delta [$];
    int other_phase [8];
    int neighbour_subch;
    string mode;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    quiet_records = $test$plusargs("viol_armed_record");
    quiet_arm = $test$plusargs("viol_armed_zero") || quiet_records;
    armed = $test$plusargs("viol_armed") || quiet_arm;
    other = $test$plusargs("viol_other");
    load = $test$plusargs("viol_load");
    check(!(load && (armed || other)), "+viol_load runs alone");
    other_phase = '{3, 4, 6, 7, 0, 2, 5, 7};
    neighbour_subch = (NumSubch > 1) ? 1 : 0;
    if (other) check(NumSubch > 1, "+viol_other needs two subchannels");
    mode = codec_on ? ", codec on" : "";
    if (armed && !quiet_arm) mode = {mode, ", sequencer armed"};
    if (quiet_arm) mode = {mode, quiet_records ? ", sequencer armed on a record-only branch" :
                                                 ", sequencer armed on a branch of action word zero"};
    if (other) mode = {mode, ", subchannel 1 in the tap clock"};
    if (load) mode = {mode, ", a system-time load from 6 clocks before to 3 after"};
    latency_timing_clear();
    apb_write(RegTiming0 + 16'(4 * TimingRcd), 32'd100);
    apb_write(RegTiming0 + 16'(4 * TimingRaaMmt), 32'hFFFF);
    if (other) pairs = 8;
    else if (load) pairs = 20;
    else pairs = (NumSubch > 2) ? NumSubch : 4;
    if (armed) latency_arm_begin();
    latency_begin();
    begin_capture(32'h1 << CtrlChecker);
    if (armed) latency_arm();
    latency_on = 1'b1;
    quiet(64);

    for (int k = 0; k < pairs; k++) begin
      bundle_t bundle;
      pd_slot_t slot;
      pd_slot_t neighbour;
      expected_viol_t viol;
      longint unsigned start;
      int act;
      int rd;
      int phase;
      int neighbour_phase;
      int delta;
      bit keep;
      longint unsigned offset_before;
      viol.subch = other ? 0 : k % NumSubch;
      viol.rule = RuleRcd;
      viol.rank = 0;
      viol.bg = k % int'(Cfg.NumBankGroups);
      viol.bank = (k / int'(Cfg.NumBankGroups)) % int'(Cfg.NumBanksPerGroup);
      viol.first_cmd = CmdAct;
      viol.second_cmd = CmdRd;
      viol.programmed = 100;
      delta = k / 2 - 6;
      keep = (k % 2 == 0);
      viol.straddle = load && (delta == -1 || delta == 0);
      phase = other ? other_phase[k] : (3 * k) % 7;
      neighbour_phase = (k < 4) ? phase - 3 : phase;
      slot = '0;
      slot.valid = 1'b1;
      slot.bg = pd_bg_t'(viol.bg);
      slot.bank = pd_bank_t'(viol.bank);
      slot.cmd = pd_cmd_e'(CmdAct);
      slot.addr = pd_addr_t'(18'h00123 + k);
      neighbour = '0;
      neighbour.valid = 1'b1;
      neighbour.cmd = pd_cmd_e'(CmdPrePb);
      neighbour.bg = pd_bg_t'((k + 1) % int'(Cfg.NumBankGroups));
      neighbour.bank = pd_bank_t'(viol.bank);
      start = cycle;
      offset_before = offset;
      if (load) begin
        longint unsigned first_clock;
        // The queues are filled between edges, so the first bundle is in the tap in the next clock. Four idle
        // clocks lead the ACT and three follow the RD, so the load has its own slot in the queue for every delta.
        @(negedge clk);
        first_clock = cycle + 1;
        for (int c = 0; c < 10; c++) begin
          planned_load_t planned;
          bundle = '0;
          if (c == 4) bundle[viol.subch][phase] = slot;
          if (c == 6) begin
            slot.cmd = pd_cmd_e'(CmdRd);
            slot.addr = pd_addr_t'(11'h010 + 8 * k);
            bundle[viol.subch][phase] = slot;
          end
          planned.load = (c == 6 + delta);
          planned.value = (8 * (first_clock + longint'(c)) + offset) & TsMask;
          if (!keep) begin
            planned.value = (planned.value + ((k % 4 == 1) ? 64'h0000_0001_0000_0000 + 64'(k) * 64'h1111
                                                            : -64'h0007_3210 - 64'(k))) & TsMask;
          end
          bundle_queue.push_back(bundle);
          load_queue.push_back(planned);
        end
      end else begin
        bundle = '0;
        bundle[viol.subch][phase] = slot;
        bundle_queue.push_back(bundle);
        bundle = '0;
        bundle_queue.push_back(bundle);
        slot.cmd = pd_cmd_e'(CmdRd);
        slot.addr = pd_addr_t'(11'h010 + 8 * k);
        bundle[viol.subch][phase] = slot;
        if (other) bundle[neighbour_subch][neighbour_phase] = neighbour;
        bundle_queue.push_back(bundle);
      end
      repeat (80) @(posedge clk);
      act = latency_find_sample(viol.subch, CmdAct, 0, viol.bg, viol.bank, start);
      rd = latency_find_sample(viol.subch, CmdRd, 0, viol.bg, viol.bank, start);
      check(act >= 0 && rd >= 0, $sformatf("pair %0d: the ACT or the RD was never sampled", k));
      if (act >= 0 && rd >= 0) begin
        viol.first_ts = latency_sampled[act].ts;
        viol.second_ts = latency_sampled[rd].ts;
        viol.second_cycle = latency_sampled[rd].cycle;
        // both timestamps are in the RD's base, which a straddling load has moved
        if (load) begin
          viol.first_ts = (viol.second_ts - 8 * (latency_sampled[rd].cycle - latency_sampled[act].cycle)) & TsMask;
          load_delta.push_back(delta);
        end
        expected.push_back(viol);
        if (other) begin
          int pre;
          pre = latency_find_sample(neighbour_subch, CmdPrePb, 0, int'(neighbour.bg), int'(neighbour.bank), start);
          check(pre >= 0 && latency_sampled[pre].cycle == latency_sampled[rd].cycle &&
                  ((viol.second_ts - latency_sampled[pre].ts) & TsMask) == longint'(phase - neighbour_phase),
                $sformatf("pair %0d: the PREpb of subchannel %0d was not sampled %0d CK ahead of the RD", k,
                          neighbour_subch, phase - neighbour_phase));
        end
        if (load) begin
          int found;
          found = -1;
          foreach (latency_load_cycles[i]) if (latency_load_cycles[i] >= start) found = i;
          check(found >= 0 && latency_load_cycles.size() == k + 1 &&
                  latency_load_cycles[found] == latency_sampled[rd].cycle + longint'(delta),
                $sformatf("pair %0d: the load was not applied %0d clocks from the RD's tap clock", k, delta));
          check((offset == offset_before) == keep,
                $sformatf("pair %0d: offset 0x%0h after the load, 0x%0h before, the load should %s it", k, offset,
                          offset_before, keep ? "keep" : "move"));
          $display("pair %0d: load %0d clocks from the RD's tap clock at clock %0d, %s the offset, straddle %0d", k,
                   delta, latency_sampled[rd].cycle + longint'(delta), keep ? "keeps" : "moves", viol.straddle);
        end
      end
    end

    latency_on = 1'b0;
    worst = latency_match(expected, "pair", index_of);
    if (worst >= 0) begin
      $display("violation latency: %0d clocks from the sampling edge to the line write, the largest of %0d pairs%s",
               worst, expected.size(), mode);
    end
    if (load && worst >= 0) begin
      foreach (expected[e]) begin
        if (index_of[e] >= 0 &&
            int'(latency_written[longint'(index_of[e])].cycle - expected[e].second_cycle) == worst) begin
          $display("largest latency with a load %0d clocks from the RD's tap clock (pair %0d)", load_delta[e], e);
        end
      end
    end
    if (armed && quiet_arm) begin
      trig_finish();
      latency_trig_match_quiet(expected, quiet_records);
      check(pd_dpi_trig_read(trig_model, SeqFires) == 0,
            $sformatf("the model fired %0d times, expected none", pd_dpi_trig_read(trig_model, SeqFires)));
    end else if (armed) begin
      trig_finish();
      trig_worst = latency_trig_match(expected);
      if (trig_worst >= 0) begin
        $display("trigger-out latency on the violation: %0d clocks from the sampling edge to the rise of trig_o, the largest of %0d pairs%s",
                 trig_worst, expected.size(), mode);
      end
      check(pd_dpi_trig_read(trig_model, SeqFires) == pairs,
            $sformatf("the model fired %0d times, expected %0d", pd_dpi_trig_read(trig_model, SeqFires), pairs));
    end
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountViolations) == longint'(pairs),
          $sformatf("%0d violation records decoded, expected %0d", pd_dpi_dec_count(mon_dec, CountViolations), pairs));
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
    check(pd_dpi_dec_count(buf_dec, CountViolations) == longint'(pairs),
          $sformatf("%0d violation records read back over APB, expected %0d", pd_dpi_dec_count(buf_dec, CountViolations),
                    pairs));
    if (armed) trig_compare_records();
  endtask

  // Refresh runs whose members break tRFC against the member before them, with the codec on. A run of four
  // REFab 2,400 CK apart stays open for 300 clocks at a time while another subchannel's ACTs flow, and a run of
  // five 64 CK apart closes at its due time. Each member after the first is the later command of a violation,
  // whose record has the member's internal time and so must reach the buffer within the latency target, ahead
  // of the run's record, which takes the internal time of the run's close.
  task automatic run_codec_run_viol();
    expected_viol_t expected [$];
    int index_of [$];
    int members [2];
    int spacing [2];
    int run_subch [2];
    longint unsigned run_index [2];
    int run_members [2];
    longint unsigned member_ts [2][$];
    int worst;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    check(codec_on, "the run violation test needs +codec and a build with the codec");
    check(NumSubch > 1, "the run violation test needs two subchannels");
    members = '{4, 5};
    spacing = '{2400, 64};
    run_subch = '{0, NumSubch - 1};
    latency_timing_clear();
    apb_write(RegTiming0 + 16'(4 * TimingRfc), 32'd4000);
    apb_write(RegTiming0 + 16'(4 * TimingRefPullin), 32'hFFFF);
    apb_write(RegRuleEnableLo, 32'h1 << RuleRfc);
    apb_write(RegRuleEnableHi, 32'h0);
    pd_dpi_dec_keep(mon_dec, 1);
    latency_begin();
    begin_capture(32'h1 << CtrlChecker);
    latency_on = 1'b1;
    quiet(64);

    for (int r = 0; r < 2; r++) begin
      int other;
      longint unsigned start;
      other = (run_subch[r] == 0) ? NumSubch - 1 : 0;
      start = cycle;
      // the run's members at phase 1, and ACTs of rank 1 on the other subchannel at phase 5 every 4 clocks
      for (int c = 0; c < (members[r] - 1) * spacing[r] / 8 + 1; c++) begin
        bundle_t bundle;
        bundle = '0;
        if (c % (spacing[r] / 8) == 0) bundle[run_subch[r]][1] = refresh_slot(CmdRefAb, 0, 0, 0);
        if (c % 4 == 0) begin
          bundle[other][5] = refresh_slot(CmdAct, 1, c % int'(Cfg.NumBankGroups), 0);
          bundle[other][5].addr = pd_addr_t'($urandom_range(18'h3FFFF));
        end
        bundle_queue.push_back(bundle);
      end
      wait_bundles();
      // the due time of the second run passes here, and the first is closed by a command of its subchannel
      repeat (40) @(posedge clk);
      if (r == 0) begin
        bundle_t bundle;
        bundle = '0;
        bundle[run_subch[r]][3] = refresh_slot(CmdAct, 1, 2, 1);
        bundle_queue.push_back(bundle);
        wait_bundles();
      end
      repeat (40) @(posedge clk);
      for (int m = 0; m < members[r]; m++) begin
        int found;
        found = latency_find_sample(run_subch[r], CmdRefAb, 0, 0, 0, start);
        check(found >= 0, $sformatf("run %0d: member %0d was never sampled", r, m));
        if (found < 0) break;
        member_ts[r].push_back(latency_sampled[found].ts);
        if (m > 0) begin
          expected_viol_t viol;
          viol.subch = run_subch[r];
          viol.rule = RuleRfc;
          viol.rank = 0;
          viol.bg = 0;
          viol.bank = 0;
          viol.first_cmd = CmdRefAb;
          viol.second_cmd = CmdRefAb;
          viol.first_ts = member_ts[r][m-1];
          viol.second_ts = latency_sampled[found].ts;
          viol.second_cycle = latency_sampled[found].cycle;
          viol.programmed = 4000;
          viol.straddle = 1'b0;
          expected.push_back(viol);
        end
        start = latency_sampled[found].cycle + 1;
      end
    end

    latency_on = 1'b0;
    worst = latency_match(expected, "run member", index_of);
    if (worst >= 0) begin
      $display("run member violation latency: %0d clocks, the largest of %0d members", worst, expected.size());
    end
    end_capture();
    check_capture_registers();
    apb_write(RegRuleEnableLo, 32'hFFFF_FFFF);
    apb_write(RegRuleEnableHi, 32'hFFFF_FFFF);

    // the runs' records in the decoded trace, against the violation records' places
    run_members = '{0, 0};
    run_index = '{0, 0};
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind != KindCommand || field_a[4:0] != 5'(CmdRefAb)) continue;
      for (int r = 0; r < 2; r++) begin
        if (subch == run_subch[r] && run_members[r] < members[r]) begin
          if (run_members[r] == 0) run_index[r] = index;
          check(index == run_index[r], $sformatf("run %0d: member %0d decoded from record %0d, the run's first from %0d",
                                                 r, run_members[r], index, run_index[r]));
          check(ts == member_ts[r][run_members[r]],
                $sformatf("run %0d: member %0d decodes at 0x%0h, sampled at 0x%0h", r, run_members[r], ts,
                          member_ts[r][run_members[r]]));
          run_members[r]++;
          break;
        end
      end
    end
    expect_runs(2, "with violations");
    for (int r = 0; r < 2; r++) begin
      int first;
      check(run_members[r] == members[r], $sformatf("run %0d: %0d members decoded, %0d issued", r, run_members[r],
                                                    members[r]));
      first = (r == 0) ? 0 : members[0] - 1;
      for (int m = 1; m < members[r]; m++) begin
        int at;
        at = index_of[first + m - 1];
        if (at < 0) continue;
        // a violation has its later member's internal time, the run record that of its close, which can equal
        // the last member's time and then sorts first by class
        if (m < members[r] - 1) begin
          check(longint'(at) < run_index[r],
                $sformatf("run %0d: the violation of member %0d (record %0d) follows the run's record %0d", r, m, at,
                          run_index[r]));
        end
        $display("run %0d: violation of member %0d is record %0d, the run's record is %0d", r, m, at, run_index[r]);
      end
    end
  endtask
