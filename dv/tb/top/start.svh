  // ---------------------------------------------------------------------------------------------------------
  // A time load near the start of capture (Trace buffer, Time). Capture is off, and the write that sets
  // CTRL.capture has access clock c. For each placement of the load clock L from c - 3 to c + 8 a new
  // capture is made, in which every subchannel issues at phases 0, 3 and 6 of every clock from c - 4 to
  // c + 10. The trace must hold exactly the commands of clocks c onwards, each at the stamp of its clock's
  // base, and the load's time-load record exactly when L >= c, first in the trace when L = c. A software
  // trigger cannot share clock c with the write, because the APB takes one access a clock.

  localparam int StartBusyBefore = 4;
  localparam int StartBusyAfter = 10;
  localparam int StartLead = 12;

  task automatic run_start_load();
    int placements [10];
    int missing_loads;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    placements = '{-3, -2, -1, 0, 1, 2, 3, 4, 6, 8};
    traffic = TrafficIdle;
    skid_limit = 0;
    missing_loads = 0;
    pd_dpi_dec_keep(mon_dec, 1);
    foreach (placements[i]) begin
      longint unsigned start;
      longint unsigned access;
      longint unsigned load_clock;
      longint unsigned load_ts;
      longint unsigned old_offset;
      longint unsigned new_offset;
      longint unsigned first_ts;
      longint unsigned commands;
      longint unsigned lines;
      longint unsigned first_seq;
      longint unsigned first_count;
      longint unsigned expected_loads;
      int first_kind;
      int first_subch;
      longint unsigned first_cmd_ts;
      bit have_first_cmd;
      int position;
      logic [31:0] unused;
      string where;

      repeat (QuietClocks) @(posedge clk);
      clear_counters();
      codec_clear_counters();
      codec_enable(32'h0);
      ctrl_value = codec_bits() | 32'h1;
      wait_clock(cycle + 1);
      start = cycle;
      access = start + StartLead;
      load_clock = access + longint'(placements[i]);
      where = $sformatf("load in clock c%s%0d", (placements[i] < 0) ? "-" : "+",
                        (placements[i] < 0) ? -placements[i] : placements[i]);
      old_offset = offset;
      load_ts = (64'h0000_0456_0000_0000 + longint'(i) * 64'h0000_0001_0010_0000 +
                 longint'($urandom_range(16'hFFFF))) & TsMask;
      new_offset = (load_ts - 8 * load_clock) & TsMask;
      first_ts = (8 * access + ((load_clock <= access) ? new_offset : old_offset)) & TsMask;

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
          wait_clock(load_clock - 1);
          load_value = load_ts;
          load_request = 1'b1;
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
        apb_placed(1'b1, RegCtrl, ctrl_value, access, unused);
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
      expected_loads = (placements[i] >= 0) ? 1 : 0;
      $display("start in clock c = %0d, %s: %0d time-load records (%0d expected), %0d of %0d commands, first record 0x%0h",
               access, where, pd_dpi_dec_count(mon_dec, CountTimeLoads), expected_loads,
               pd_dpi_dec_count(mon_dec, CountCommands), commands, first_kind);
      if (pd_dpi_dec_count(mon_dec, CountTimeLoads) != expected_loads) missing_loads++;
      check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == expected_loads,
            $sformatf("%s: %0d time-load records in the trace, expected %0d", where,
                      pd_dpi_dec_count(mon_dec, CountTimeLoads), expected_loads));
      check(pd_dpi_dec_count(mon_dec, CountCommands) == commands,
            $sformatf("%s: %0d commands in the trace, clocks c to c+%0d issued %0d", where,
                      pd_dpi_dec_count(mon_dec, CountCommands), StartBusyAfter, commands));
      if (placements[i] == 0) begin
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
              pd_dpi_dec_count(buf_dec, CountCommands) == commands,
            $sformatf("%s: the APB readout decodes %0d time-load records and %0d commands", where,
                      pd_dpi_dec_count(buf_dec, CountTimeLoads), pd_dpi_dec_count(buf_dec, CountCommands)));
    end
    $display("start with a load: %0d of %0d placements with the wrong time-load records", missing_loads,
             $size(placements));
    pd_dpi_dec_keep(mon_dec, 0);
  endtask
