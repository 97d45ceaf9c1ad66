  // ---------------------------------------------------------------------------------------------------------
  // Records near the start of capture (Trace buffer, Time, Order). Capture is off, and the write that sets
  // CTRL.capture has access clock c. Each case is a capture of its own, in which every subchannel issues at
  // phases 0, 3 and 6 of every clock from c - 4 to c + 10. In the load cases a time load is placed in one
  // clock L from c - 3 to c + 8. With +start_triggers the cases place software triggers instead, one with
  // access clock c - 2 (the nearest before the write that the APB allows) and one with access clock c + 2,
  // c + 3, c + 4 or c + 6. The trace must hold exactly the commands of clocks c onwards, each at the stamp
  // of its clock's base, the load's time-load record exactly when L >= c, first in the trace when L = c,
  // and the later trigger only.

  localparam int StartBusyBefore = 4;
  localparam int StartBusyAfter = 10;
  localparam int StartLead = 12;

  task automatic run_start_load();
    int placements [10];
    int trigger_clocks [4];
    bit triggers;
    int cases;
    int failed_cases;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    placements = '{-3, -2, -1, 0, 1, 2, 3, 4, 6, 8};
    trigger_clocks = '{2, 3, 4, 6};
    triggers = $test$plusargs("start_triggers");
    cases = triggers ? $size(trigger_clocks) : $size(placements);
    traffic = TrafficIdle;
    skid_limit = 0;
    failed_cases = 0;
    pd_dpi_dec_keep(mon_dec, 1);
    for (int i = 0; i < cases; i++) begin
      longint unsigned start;
      longint unsigned access;
      longint unsigned load_clock;
      longint unsigned trigger_clock;
      longint unsigned load_ts;
      longint unsigned old_offset;
      longint unsigned new_offset;
      longint unsigned first_ts;
      longint unsigned trigger_ts;
      longint unsigned commands;
      longint unsigned lines;
      longint unsigned first_seq;
      longint unsigned first_count;
      longint unsigned expected_loads;
      longint unsigned expected_triggers;
      int first_kind;
      int first_subch;
      longint unsigned first_cmd_ts;
      bit have_first_cmd;
      int position;
      int errors_before;
      logic [31:0] unused;
      string where;

      repeat (QuietClocks) @(posedge clk);
      clear_counters();
      codec_clear_counters();
      codec_enable(32'h0);
      ctrl_value = codec_bits() | 32'h1;
      errors_before = errors;
      wait_clock(cycle + 1);
      start = cycle;
      access = start + StartLead;
      load_clock = triggers ? 0 : access + longint'(placements[i]);
      trigger_clock = triggers ? access + longint'(trigger_clocks[i]) : 0;
      if (triggers) where = $sformatf("triggers in clocks c-2 and c+%0d", trigger_clocks[i]);
      else where = $sformatf("load in clock c%s%0d", (placements[i] < 0) ? "-" : "+",
                             (placements[i] < 0) ? -placements[i] : placements[i]);
      old_offset = offset;
      load_ts = (64'h0000_0456_0000_0000 + longint'(i) * 64'h0000_0001_0010_0000 +
                 longint'($urandom_range(16'hFFFF))) & TsMask;
      new_offset = triggers ? old_offset : (load_ts - 8 * load_clock) & TsMask;
      first_ts = (8 * access + ((load_clock <= access) ? new_offset : old_offset)) & TsMask;
      trigger_ts = (8 * trigger_clock + ((load_clock <= trigger_clock) ? new_offset : old_offset)) & TsMask;
      expected_loads = (!triggers && placements[i] >= 0) ? 1 : 0;
      expected_triggers = triggers ? 1 : 0;

      // the first bundle is the tap of clock start + 1
      commands = 0;
      for (longint unsigned t = start + 1; t <= access + StartBusyAfter; t++) begin
        bundle_t bundle;
        bundle = '0;
        if (t + StartBusyBefore >= access) begin
          for (int s = 0; s < NumSubch; s++) begin
            for (int p = 0; p < 8; p += 3) begin
              bundle[s][p] = refresh_slot(CmdPrePb, (p / 3 + s) % int'(Cfg.NumRanks), int'(t % Cfg.NumBankGroups),
                                          (p / 3) % int'(Cfg.NumBanksPerGroup));
            end
          end
          if (t >= access) commands += longint'(3 * NumSubch);
        end
        bundle_queue.push_back(bundle);
      end

      fork
        begin
          if (!triggers) begin
            wait_clock(load_clock - 1);
            load_value = load_ts;
            load_request = 1'b1;
          end
        end
        begin
          // commands sampled from the end of clock c on belong to the capture
          wait_clock(access);
          pd_dpi_sb_reset(sb);
          capture_offset_known = 1'b1;
          capture_offset = offset;
          capture_reference = (8 * access + offset) & TsMask;
          pd_dpi_dec_begin(mon_dec, 1, 1, capture_offset);
          pd_dpi_dec_reference(mon_dec, capture_reference);
          monitor_lines = 0;
          open_pending = 1'b0;
          shadow.delete();
          stray_lines = 0;
          monitor_on = 1'b1;
          log_on = 1'b1;
        end
        begin
          if (triggers) apb_placed(1'b1, RegSwTrigger, 32'h1, access - 2, unused);
          apb_placed(1'b1, RegCtrl, ctrl_value, access, unused);
          if (triggers) begin
            apb_placed(1'b1, RegSwTrigger, 32'h1, trigger_clock, unused);
            pd_dpi_sb_trigger(sb, 8 * trigger_clock, trigger_ts, 0);
          end
        end
      join
      wait_bundles();
      end_capture();
      check_capture_registers();

      // the first records of the trace
      first_kind = -1;
      first_subch = -1;
      first_cmd_ts = 0;
      have_first_cmd = 1'b0;
      position = 0;
      while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
        if (kind == KindSync) continue;
        if (position == 0) begin
          first_kind = kind;
          first_subch = subch;
        end
        if (kind == KindCommand && position <= 1 && !have_first_cmd) begin
          have_first_cmd = 1'b1;
          first_cmd_ts = ts;
        end
        position++;
      end
      $display("start in clock c = %0d, %s: %0d time-load records (%0d expected), %0d software triggers (%0d expected), %0d of %0d commands, first record 0x%0h",
               access, where, pd_dpi_dec_count(mon_dec, CountTimeLoads), expected_loads,
               pd_dpi_dec_count(mon_dec, CountTriggers), expected_triggers, pd_dpi_dec_count(mon_dec, CountCommands),
               commands, first_kind);
      check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == expected_loads,
            $sformatf("%s: %0d time-load records in the trace, expected %0d", where,
                      pd_dpi_dec_count(mon_dec, CountTimeLoads), expected_loads));
      check(pd_dpi_dec_count(mon_dec, CountTriggers) == expected_triggers,
            $sformatf("%s: %0d trigger records in the trace, expected %0d", where,
                      pd_dpi_dec_count(mon_dec, CountTriggers), expected_triggers));
      check(pd_dpi_dec_count(mon_dec, CountCommands) == commands,
            $sformatf("%s: %0d commands in the trace, clocks c to c+%0d issued %0d", where,
                      pd_dpi_dec_count(mon_dec, CountCommands), StartBusyAfter, commands));
      if (!triggers && placements[i] == 0) begin
        check(first_kind == KindTimeLoad,
              $sformatf("%s: the first record of the trace is of kind 0x%0h, not the time-load record", where,
                        first_kind));
      end else begin
        check(first_kind == KindCommand && first_subch == 0,
              $sformatf("%s: the first record of the trace is of kind 0x%0h on subchannel %0d, not the command at phase 0 of clock c",
                        where, first_kind, first_subch));
      end
      check(have_first_cmd && first_cmd_ts == first_ts,
            $sformatf("%s: the first command of the trace is stamped 0x%0h, phase 0 of clock c reads 0x%0h", where,
                      first_cmd_ts, first_ts));

      read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
      check(pd_dpi_dec_count(buf_dec, CountTimeLoads) == expected_loads &&
              pd_dpi_dec_count(buf_dec, CountTriggers) == expected_triggers &&
              pd_dpi_dec_count(buf_dec, CountCommands) == commands,
            $sformatf("%s: the APB readout decodes %0d time-load records, %0d trigger records and %0d commands", where,
                      pd_dpi_dec_count(buf_dec, CountTimeLoads), pd_dpi_dec_count(buf_dec, CountTriggers),
                      pd_dpi_dec_count(buf_dec, CountCommands)));
      if (errors != errors_before) failed_cases++;
    end
    $display("records near the start of capture: %0d of %0d cases failed", failed_cases, cases);
    pd_dpi_dec_keep(mon_dec, 0);
  endtask
