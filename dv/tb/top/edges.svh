  // Edges of the time base and of capture: the offset around a load (software triggers and TIME_OFFSET
  // reads placed clock by clock), a restart of capture right after a freeze under backlog, a software stop
  // under overload of every subchannel, and a refresh run that is open when its skid buffer overflows.

  // the clock whose ending edge completed the last APB transfer, as seen by a process of the edge
  longint unsigned edge_apb_done;

  always @(posedge clk) begin
    if (rst_ni && apb_req.psel && apb_req.penable && apb_rsp.pready) edge_apb_done = cycle;
  end

  // waits until clock c is running (returns just after the edge that starts it)
  task automatic wait_clock(input longint unsigned c);
    #1;
    while (cycle < c) begin
      @(posedge clk);
      #1;
    end
  endtask

  // One APB transfer whose first access clock is first_access: its setup phase is driven in the clock before.
  // A write completes in its first access clock and a read one clock later (Registers), which is checked.
  task automatic apb_placed(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                            input longint unsigned first_access, output logic [31:0] rdata);
    int waits;
    while (apb_busy) @(posedge clk);
    apb_busy = 1'b1;
    #1;
    check(cycle < first_access, $sformatf("APB access placed at clock %0d, reached in clock %0d", first_access,
                                          cycle));
    wait_clock(first_access - 1);
    apb_req.paddr <= address;
    apb_req.pwrite <= write;
    apb_req.pwdata <= wdata;
    apb_req.pstrb <= 4'hF;
    apb_req.pprot <= 3'b000;
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
      waits++;
      if (waits > 1000) break;
    end
    rdata = apb_rsp.prdata;
    check(!apb_rsp.pslverr, $sformatf("placed APB access to 0x%04h answered with PSLVERR", address));
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
    #1;
    apb_done_cycle = edge_apb_done;
    check(edge_apb_done == first_access + (write ? 0 : 1),
          $sformatf("placed APB %s of 0x%04h with first access clock %0d completed in clock %0d",
                    write ? "write" : "read", address, first_access, edge_apb_done));
    apb_busy = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------------------
  // The time offset around a load (Time, Order, Registers). A load in clock L stamps clock L and later in the
  // new base. A software trigger whose access clock is A has internal time 8A and the timestamp 8A plus the
  // offset that stamps clock A, so it is in the new base for A >= L. A TIME_OFFSET read whose first access
  // clock is A returns the old offset for A <= L and the new one for A >= L + 1. For each placement of A
  // (L - 1, L, L + 1, L + 2) a load is made with a software trigger, a TIME_OFFSET_LO read or a
  // TIME_OFFSET_HI read at that placement, while every phase of every subchannel issues from clock L - 3 to
  // L + 4. The trigger records are checked against the timestamps of the commands of their clock and their
  // place between phase 0 and phase 1 of that clock, and the reads against the two offsets.

  localparam int LoadBusyBefore = 3;
  localparam int LoadBusyAfter = 4;

  typedef struct {
    int placement;
    int what;                 // 0 software trigger, 1 TIME_OFFSET_LO read, 2 TIME_OFFSET_HI read
    longint unsigned load_clock;
    longint unsigned access;
    longint unsigned old_offset;
    longint unsigned new_offset;
    longint unsigned expected_ts;
  } load_edge_t;

  task automatic run_time_offset_load();
    load_edge_t cases [$];
    longint unsigned cmd_index [longint unsigned];
    longint unsigned trig_ts [$];
    longint unsigned trig_index [$];
    int placements [4];
    int k;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    int failures;
    placements = '{-1, 0, 1, 2};
    traffic = TrafficIdle;
    skid_limit = 0;
    pd_dpi_dec_keep(mon_dec, 1);
    begin_capture(32'h0);
    k = 0;
    for (int what = 0; what < 3; what++) begin
      foreach (placements[i]) begin
        load_edge_t c;
        logic [31:0] value;
        longint unsigned start;
        longint unsigned delta;
        wait_clock(cycle + 1);
        start = cycle;
        c.placement = placements[i];
        c.what = what;
        c.load_clock = start + 8;
        c.access = c.load_clock + longint'(placements[i]);
        c.old_offset = offset;
        // the new base is ahead by an amount that changes both words of the offset
        delta = 64'h0000_0123_4000_0000 + longint'(k) * 64'h0000_0001_0001_1008;
        if (k % 2 == 1) delta = -delta;
        c.new_offset = (c.old_offset + delta) & TsMask;
        c.expected_ts = (8 * c.access + ((c.access >= c.load_clock) ? c.new_offset : c.old_offset)) & TsMask;
        // every phase of every subchannel from L - 3 to L + 4; the first bundle is the tap of clock start + 1
        for (longint unsigned t = start + 1; t <= c.load_clock + LoadBusyAfter; t++) begin
          bundle_t bundle;
          bundle = '0;
          if (t + LoadBusyBefore >= c.load_clock) begin
            for (int s = 0; s < NumSubch; s++) begin
              for (int p = 0; p < 8; p++) begin
                bundle[s][p] = refresh_slot(CmdPrePb, (p + s) % int'(Cfg.NumRanks), p % int'(Cfg.NumBankGroups),
                                            (p / 2) % int'(Cfg.NumBanksPerGroup));
              end
            end
          end
          bundle_queue.push_back(bundle);
        end
        fork
          begin
            wait_clock(c.load_clock - 1);
            load_value = (8 * c.load_clock + c.new_offset) & TsMask;
            load_request = 1'b1;
          end
          begin
            if (what == 0) begin
              apb_placed(1'b1, RegSwTrigger, 32'h1, c.access, value);
              pd_dpi_sb_trigger(sb, 8 * c.access, c.expected_ts, 0);
            end else begin
              apb_placed(1'b0, (what == 1) ? RegTimeOffsetLo : RegTimeOffsetHi, '0, c.access, value);
            end
          end
        join
        wait_clock(c.load_clock + LoadBusyAfter + 2);
        check(offset == c.new_offset, $sformatf("placement %0d: testbench offset 0x%0h after the load, expected 0x%0h",
                                                c.placement, offset, c.new_offset));
        if (what > 0) begin
          longint unsigned want;
          want = (c.access >= c.load_clock + 1) ? c.new_offset : c.old_offset;
          want = (what == 1) ? (want & 64'hFFFF_FFFF) : (want >> 32);
          $display("load in clock %0d, TIME_OFFSET_%s read with first access clock L%s%0d: 0x%08h, expected 0x%08h (%s offset)",
                   c.load_clock, (what == 1) ? "LO" : "HI", (c.placement < 0) ? "-" : "+",
                   (c.placement < 0) ? -c.placement : c.placement, value, 32'(want),
                   (c.access >= c.load_clock + 1) ? "new" : "old");
          check(value == 32'(want),
                $sformatf("TIME_OFFSET_%s read with first access clock L%s%0d (load in clock %0d) returns 0x%08h, expected the %s offset's 0x%08h (old 0x%0h, new 0x%0h)",
                          (what == 1) ? "LO" : "HI", (c.placement < 0) ? "-" : "+",
                          (c.placement < 0) ? -c.placement : c.placement, c.load_clock, value,
                          (c.access >= c.load_clock + 1) ? "new" : "old", 32'(want), c.old_offset, c.new_offset));
        end
        cases.push_back(c);
        k++;
        repeat (30) @(posedge clk);
      end
    end
    check_time_offset();
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0,
          $sformatf("%0d gap records: the traffic around the loads lost commands", pd_dpi_dec_count(mon_dec, CountGaps)));
    check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == longint'(cases.size()),
          $sformatf("%0d time-load records, expected %0d", pd_dpi_dec_count(mon_dec, CountTimeLoads), cases.size()));

    // commands by subchannel and timestamp, and the software trigger records in trace order
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindCommand) cmd_index[(ts << 3) | longint'(subch)] = index;
      if (kind == KindTrigger && field_a[7:0] == 0) begin
        trig_ts.push_back(ts);
        trig_index.push_back(index);
      end
    end
    check(trig_ts.size() == 4, $sformatf("%0d software trigger records decoded, expected 4", trig_ts.size()));
    failures = 0;
    foreach (cases[i]) begin
      load_edge_t c;
      longint unsigned clock_ts;
      bit found;
      int t;
      c = cases[i];
      if (c.what != 0) continue;
      t = c.placement + 1;
      // the commands of the access clock as the testbench stamped them: phase 0 is the trigger's time
      clock_ts = c.expected_ts;
      found = cmd_index.exists((clock_ts << 3) | 0) && cmd_index.exists(((clock_ts + 1) << 3) | 0);
      check(found, $sformatf("placement L%s%0d: no decoded command of subchannel 0 at 0x%0h and 0x%0h (phases 0 and 1 of clock %0d)",
                             (c.placement < 0) ? "-" : "+", (c.placement < 0) ? -c.placement : c.placement, clock_ts,
                             clock_ts + 1, c.access));
      if (t >= trig_ts.size()) continue;
      $display("load in clock %0d, software trigger in clock L%s%0d: record at 0x%0h, expected 0x%0h (%s base), phase 0 of that clock at 0x%0h",
               c.load_clock, (c.placement < 0) ? "-" : "+", (c.placement < 0) ? -c.placement : c.placement,
               trig_ts[t], c.expected_ts, (c.access >= c.load_clock) ? "new" : "old", clock_ts);
      if (trig_ts[t] != c.expected_ts) failures++;
      check(trig_ts[t] == c.expected_ts,
            $sformatf("software trigger with access clock L%s%0d (load in clock %0d): timestamp 0x%0h, expected 0x%0h in the %s base (8 * %0d plus offset 0x%0h); the old base would give 0x%0h, the new 0x%0h",
                      (c.placement < 0) ? "-" : "+", (c.placement < 0) ? -c.placement : c.placement, c.load_clock,
                      trig_ts[t], c.expected_ts, (c.access >= c.load_clock) ? "new" : "old", c.access,
                      (c.access >= c.load_clock) ? c.new_offset : c.old_offset,
                      (8 * c.access + c.old_offset) & TsMask, (8 * c.access + c.new_offset) & TsMask));
      if (found) begin
        // after every command of phase 0 of the clock and before those of phase 1
        for (int s = 0; s < NumSubch; s++) begin
          if (cmd_index.exists((clock_ts << 3) | longint'(s))) begin
            check(cmd_index[(clock_ts << 3) | longint'(s)] < trig_index[t],
                  $sformatf("placement L%s%0d: the software trigger (record %0d) precedes phase 0 of subchannel %0d (record %0d)",
                            (c.placement < 0) ? "-" : "+", (c.placement < 0) ? -c.placement : c.placement,
                            trig_index[t], s, cmd_index[(clock_ts << 3) | longint'(s)]));
          end
          if (cmd_index.exists(((clock_ts + 1) << 3) | longint'(s))) begin
            check(cmd_index[((clock_ts + 1) << 3) | longint'(s)] > trig_index[t],
                  $sformatf("placement L%s%0d: the software trigger (record %0d) follows phase 1 of subchannel %0d (record %0d)",
                            (c.placement < 0) ? "-" : "+", (c.placement < 0) ? -c.placement : c.placement,
                            trig_index[t], s, cmd_index[((clock_ts + 1) << 3) | longint'(s)]));
          end
        end
      end
    end
    $display("time offset around a load: %0d of 4 software triggers in the wrong base", failures);
  endtask

  // ---------------------------------------------------------------------------------------------------------
  // Overload of every subchannel from a process of its own: per clock, subchannel s issues edge_feed_count
  // commands or more, one-CK precharges and self-refresh entries with an ACT at phase 0 on the odd
  // subchannels, and no refresh, so that no refresh run is open. Subchannel 0 has an SRE at phase 0 every
  // fourth clock, on which the sequencer can be armed.
  bit edge_feeding;
  int edge_feed_count;
  longint unsigned edge_feed_clock;

  function automatic bundle_t edge_overload_bundle(longint unsigned k);
    bundle_t bundle;
    bundle = '0;
    for (int s = 0; s < NumSubch; s++) begin
      int first;
      first = 0;
      if (s % 2 == 1) begin
        bundle[s][0] = make_slot(CmdAct);
        first = 2;
      end
      for (int p = first; p < 8 && p - first < edge_feed_count - (s % 2); p++) begin
        bundle[s][p] = make_slot(($urandom_range(3) == 0) ? CmdPreSb : CmdPrePb);
      end
      if (s == 0 && k % 4 == 0) bundle[0][0] = make_slot(CmdSre);
    end
    return bundle;
  endfunction

  task automatic edge_feed();
    longint unsigned k;
    k = 0;
    while (edge_feeding) begin
      while (bundle_queue.size() < 4) begin
        bundle_queue.push_back(edge_overload_bundle(k));
        k++;
      end
      @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------------------------------------
  // Restart at once after a freeze under backlog (Trace buffer; AXI drain, Flushing and the end of capture).
  // Both subchannels issue eight and seven commands a clock, so the skid buffers stay full and drop, and
  // the sequencer fires and records on every SRE of subchannel 0. The stop mode fills the ring; in the
  // first clock after capture ends software clears CTRL.capture and sets it again two clocks later (the
  // earliest the APB allows), while the traffic goes on. The new capture must hold exactly the commands
  // stamped from the access clock of the setting write on, each once at its timestamp or counted by a gap,
  // none stamped before it, every coded delta decodable, and its trigger records and TRIG_COUNT/TRIG_LINE
  // only those of its own steps.
  task automatic run_restart_backlog();
    longint unsigned start_clock;
    longint unsigned start_ts;
    longint unsigned freeze_clock;
    longint unsigned clear_access;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    longint unsigned sre_ts [longint unsigned];
    longint unsigned sre_decoded [longint unsigned];
    longint unsigned trig_found [longint unsigned];
    longint unsigned first_trig_index;
    longint unsigned first_trig_line;
    longint unsigned old_records;
    longint unsigned seq_gaps;
    bit have_trig;
    logic [31:0] value;
    int waited;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    int run_clocks;
    int restart_quiet;
    check(NumSubch > 1, "the restart test needs two subchannels");
    if (!$value$plusargs("restart_quiet=%d", restart_quiet)) restart_quiet = 0;
    if (!$value$plusargs("run_clocks=%d", run_clocks)) run_clocks = 600;
    // comparator 0 on SRE of subchannel 0; state 0 fires and records on it and stays
    apb_write(TrigBase + 16'(Comparator0), 32'h1F);
    apb_write(TrigBase + 16'(Comparator0 + 'hC), 32'(CmdSre));
    apb_write(TrigBase + 16'(Comparator0 + 'h18), 32'h0);
    apb_write(TrigBase + 16'(State0 + 'h00), 32'h1);
    apb_write(TrigBase + 16'(State0 + 'h04), 32'(CondComparator));
    apb_write(TrigBase + 16'(State0 + 'h08), 32'd1);
    apb_write(TrigBase + 16'(State0 + 'h0C), 32'(ActionFire | ActionRecord));
    apb_write(TrigBase + 16'(SeqCtrl), 32'h1);
    pd_dpi_dec_keep(mon_dec, 1);
    traffic = TrafficIdle;
    skid_limit = 0;
    edge_feed_count = 8;
    // the first capture, stop mode, not decoded: only its end matters here
    begin_capture(32'h0);
    monitor_on = 1'b0;
    log_on = 1'b0;
    edge_feeding = 1'b1;
    fork
      edge_feed();
    join_none
    waited = 0;
    while (dut.capturing && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    check(!dut.capturing, "the first capture did not end in stop mode");
    // +restart_quiet=N, a control: the traffic pauses for N clocks before the restart and goes on from the
    // clock after the start, so that no command is stamped in the clocks before it
    if (restart_quiet > 0) begin
      edge_feeding = 1'b0;
      repeat (restart_quiet) @(posedge clk);
    end
    // the first clock in which capture is off
    #1;
    freeze_clock = cycle;
    // the clear's setup phase in this clock, its access in the next
    clear_access = cycle + 1;
    apb_placed(1'b1, RegCtrl, ctrl_value & ~32'h1, clear_access, value);
    start_clock = clear_access + 2;
    fork
      begin
        wait_clock(start_clock);
        // commands sampled from the end of this clock on belong to the new capture
        pd_dpi_sb_reset(sb);
        capture_offset_known = 1'b1;
        capture_offset = offset;
        capture_reference = (8 * start_clock + offset) & TsMask;
        start_ts = capture_reference;
        pd_dpi_dec_begin(mon_dec, 1, 1, capture_offset);
        pd_dpi_dec_reference(mon_dec, capture_reference);
        monitor_lines = 0;
        open_pending = 1'b0;
        shadow.delete();
        stray_lines = 0;
        monitor_on = 1'b1;
        log_on = 1'b1;
        if (restart_quiet > 0) begin
          edge_feeding = 1'b1;
          fork
            edge_feed();
          join_none
        end
      end
      apb_placed(1'b1, RegCtrl, ctrl_value, start_clock, value);
    join
    $display("capture ended in clock %0d, CTRL.capture cleared in clock %0d and set in clock %0d (timestamp 0x%0h)",
             freeze_clock, clear_access, start_clock, start_ts);
    repeat (4) @(posedge clk);
    check(dut.capturing, "capture did not start again after the clear and the set of CTRL.capture");
    repeat (run_clocks) @(posedge clk);
    edge_feeding = 1'b0;
    repeat (2) @(posedge clk);
    bundle_queue.delete();
    // the last SREs leave the skid buffer and reach the sequencer before it is disarmed
    repeat (QuietClocks) @(posedge clk);
    apb_write(TrigBase + 16'(SeqCtrl), 32'h0);
    end_capture();
    $display("restart: %0d lines left the packer between the two captures", stray_lines);

    // records of the new capture
    old_records = 0;
    seq_gaps = 0;
    have_trig = 1'b0;
    first_trig_index = 0;
    first_trig_line = 0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      bit stamped_early;
      stamped_early = ((ts - start_ts) & TsMask) > (TsMask >> 1);
      if (kind == KindCommand || kind == KindGap || kind == KindTrigger || kind == KindTimeLoad ||
          kind == KindViolation) begin
        if (stamped_early) begin
          old_records++;
          if (old_records <= 8) begin
            check(1'b0, $sformatf("record %0d of kind 0x%0h (subch %0d) at 0x%0h is stamped before the start at 0x%0h",
                                  index, kind, subch, ts, start_ts));
          end
        end
      end
      if (kind == KindCommand && subch == 0 && field_a[4:0] == 5'(CmdSre) && !stamped_early) sre_decoded[ts] = index;
      if (kind == KindGap && field_a[7:0] == 3) seq_gaps++;
      // the first trigger record of the new capture is the one that TRIG_COUNT and TRIG_LINE must give
      if (kind == KindTrigger && field_a[7:0] <= 1 && !stamped_early) begin
        if (!have_trig) begin
          have_trig = 1'b1;
          first_trig_index = index;
          first_trig_line = line;
        end
        check(field_a[7:0] == 1, $sformatf("trigger record %0d of source %0d, only the sequencer fires here", index,
                                           field_a[7:0]));
        trig_found[ts] = index;
      end
    end
    check(old_records == 0, $sformatf("%0d records of the new capture are stamped before its start", old_records));
    // each trigger record is the fire on a decoded SRE of the new capture, and each such SRE has its record
    foreach (trig_found[t]) begin
      check(sre_decoded.exists(t), $sformatf("trigger record %0d at 0x%0h matches no SRE of the new capture",
                                             trig_found[t], t));
    end
    if (seq_gaps == 0) begin
      foreach (sre_decoded[t]) begin
        check(trig_found.exists(t), $sformatf("no trigger record for the SRE at 0x%0h (record %0d)", t,
                                              sre_decoded[t]));
      end
    end
    check(have_trig, "no trigger record in the new capture");
    $display("restart: %0d SRE commands and %0d trigger records decoded, %0d sequencer gap records", sre_decoded.size(),
             trig_found.size(), seq_gaps);
    if (have_trig) begin
      expect_reg(RegTrigCount, 32'(first_trig_index), '1, "TRIG_COUNT (the new capture's first trigger record)");
      expect_reg(RegTrigLine, 32'(first_trig_line % BufferLines), '1,
                 "TRIG_LINE (the new capture's first trigger record)");
    end
    expect_reg(RegRecords, 32'(pd_dpi_dec_count(mon_dec, CountRecords)), '1, "RECORDS");
    apb_read(RegStatus, value);
    check(!value[StatusCapturing] && value[StatusDone] && (value[StatusTriggered] == have_trig),
          $sformatf("STATUS 0x%08h after the stop of the new capture", value));
    $display("restart: %0d commands decoded, %0d lost in gaps, %0d errors in the monitored trace",
             pd_dpi_dec_count(mon_dec, CountCommands), pd_dpi_dec_count(mon_dec, CountGapLost),
             pd_dpi_dec_errors(mon_dec));
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
    check(pd_dpi_dec_count(buf_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "readout and monitor decode different numbers of commands");
  endtask

  // ---------------------------------------------------------------------------------------------------------
  // Software stop with every subchannel overloaded (Trace buffer). Every subchannel issues seven or eight
  // commands a clock, far above the twelve records a clock that the packer takes, so the skid buffers drop
  // and the trace FIFOs fill and drop, and the traffic goes on through the stop. After the clear the trace
  // path must take every command and skid loss stamped up to the access clock of the clearing write and
  // none stamped later, and capture ends only once every record with an earlier internal time has been
  // packed, no earlier than 64 clocks after the clear: every command stamped up to that clock is in the
  // trace once or counted by a gap, and none stamped after it.
  task automatic run_stop_drain_overload();
    longint unsigned clear_clock;
    longint unsigned end_clock;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    logic [31:0] value;
    int waited;
    int load_clocks;
    int full_fifos;
    longint unsigned clear_ts;
    longint unsigned late;
    longint unsigned in_clear_clock;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    if (!$value$plusargs("load_clocks=%d", load_clocks)) load_clocks = 150;
    traffic = TrafficIdle;
    skid_limit = 0;
    if (!$value$plusargs("feed=%d", edge_feed_count)) edge_feed_count = 8;
    // The trace is judged from the buffer: the packer's lines are not decoded, because lines that it
    // finishes after the end of capture are not in the buffer.
    shadow_on = 1'b0;
    monitor_limit = 0;
    begin_capture(32'h0);
    edge_feeding = 1'b1;
    fork
      edge_feed();
    join_none
    repeat (load_clocks) @(posedge clk);
    #1;
    clear_clock = cycle + 2;
    // the first timestamp after the clock of the clear
    clear_ts = (8 * (clear_clock + 1) + offset) & TsMask;
    ctrl_value &= ~32'h1;
    fork
      begin
        // commands of the clear's clock belong to the trace, those sampled at the edge after it do not
        wait_clock(clear_clock + 1);
        log_on = 1'b0;
      end
      apb_placed(1'b1, RegCtrl, ctrl_value, clear_clock, value);
    join
    waited = 0;
    while (dut.capturing && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    #1;
    end_clock = cycle;
    check(!dut.capturing, "capture still on 20,000 clocks after the software stop");
    edge_feeding = 1'b0;
    repeat (2) @(posedge clk);
    bundle_queue.delete();
    $display("stop drain under overload: CTRL.capture cleared in clock %0d, capture off from clock %0d (%0d clocks)",
             clear_clock, end_clock, end_clock - clear_clock);
    check(end_clock >= clear_clock + 64, $sformatf("capture ended %0d clocks after the clear, at least 64 expected",
                                                   end_clock - clear_clock));
    traffic = TrafficIdle;
    repeat (QuietClocks) @(posedge clk);
    monitor_on = 1'b0;
    apb_read(RegStatus, value);
    check(!value[StatusCapturing] && value[StatusDone], $sformatf("STATUS 0x%08h after the stop", value));
    pd_dpi_dec_keep(buf_dec, 1);
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
    expect_reg(RegRecords, 32'(pd_dpi_dec_count(buf_dec, CountRecords)), '1, "RECORDS against the buffer's records");
    // commands stamped after the clock of the clear, which the scoreboard does not expect
    late = 0;
    in_clear_clock = 0;
    while (pd_dpi_dec_pop(buf_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindCommand && ((ts - clear_ts) & TsMask) < (TsMask >> 1)) late++;
      if (kind == KindCommand && ((clear_ts - ts) & TsMask) <= 8 && ts != clear_ts) in_clear_clock++;
    end
    pd_dpi_dec_keep(buf_dec, 0);
    $display("stop drain under overload: %0d commands of the clear's clock and %0d stamped after it in the buffer",
             in_clear_clock, late);
    check(late == 0, $sformatf("%0d commands stamped after the clock of the clear are in the trace", late));
    full_fifos = 0;
    for (int s = 0; s < NumSubch; s++) begin
      if (pd_dpi_dec_count(buf_dec, CountTraceLost0 + s) > 0) full_fifos++;
    end
    $display("stop drain under overload: %0d commands in the buffer, %0d counted by gap records, %0d stamped up to the clear's clock neither, trace FIFO gaps on %0d of %0d subchannels",
             pd_dpi_dec_count(buf_dec, CountCommands), pd_dpi_dec_count(buf_dec, CountGapLost),
             pd_dpi_dec_count(buf_dec, CountMissing), full_fifos, NumSubch);
    check(full_fifos == NumSubch, $sformatf("the trace FIFOs of only %0d of %0d subchannels dropped records",
                                            full_fifos, NumSubch));
    shadow_on = 1'b1;
    monitor_limit = 64'hFFFF_FFFF_FFFF_FFFF;
  endtask

  // ---------------------------------------------------------------------------------------------------------
  // A refresh run open when its skid buffer overflows, codec on (Coded command records, Choice of forms and
  // Refresh runs). Subchannel 0 issues a refresh at every phase for twelve clocks, REFab or REFsb of one
  // rank, bank group and bank, so the commands join runs at a spacing of 1 CK with no step (17 members a
  // run) and the skid buffer overflows in the middle of a run. The bursts start at each phase in turn, so
  // the first lost command falls at different places of its run, and subchannel 1 issues a PREpb every
  // clock. Every command must decode at its timestamp or lie in a gap (Choice of forms, as settled): the
  // first command stamped after a gap's first lost command carries an absolute time and joins no run, and a
  // run whose members all precede the gap's first lost command keeps the time form of its first member,
  // written before the gap record or after it. The decoder checks the time forms; the test checks that no
  // run has members on both sides of a gap's first lost command, and reports how many runs were written
  // after the gap record that follows their members.
  typedef struct {
    longint unsigned index;
    longint unsigned first_ts;
    int source;
  } gap_seen_t;

  task automatic run_codec_gap_run();
    gap_seen_t gaps [$];
    longint unsigned member_index [$];
    longint unsigned member_ts [$];
    bit member_refresh [$];
    int open_at_loss;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    int late_runs;
    int across;
    int bursts;
    int edge_run_clocks;
    check(codec_on, "the gap-run test needs +codec and a build with the codec");
    check(NumSubch > 1, "the gap-run test needs two subchannels");
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 16;
    if (!$value$plusargs("edge_clocks=%d", edge_run_clocks)) edge_run_clocks = 360;
    traffic = TrafficIdle;
    skid_limit = 0;
    pd_dpi_dec_keep(mon_dec, 1);
    begin_capture(32'h0);
    for (int b = 0; b < bursts; b++) begin
      int cmd;
      int length;
      cmd = (b % 2 == 0) ? CmdRefAb : CmdRefSb;
      length = 10 + b % 5;
      for (int c = 0; c < length; c++) begin
        bundle_t bundle;
        bundle = '0;
        for (int p = (c == 0) ? b % 8 : 0; p < 8; p++) begin
          bundle[0][p] = refresh_slot(cmd, b % int'(Cfg.NumRanks), (b / 2) % int'(Cfg.NumBankGroups),
                                      (b / 4) % int'(Cfg.NumBanksPerGroup));
        end
        bundle[1][(c + b) % 8] = refresh_slot(CmdPrePb, 0, c % int'(Cfg.NumBankGroups), 0);
        bundle_queue.push_back(bundle);
      end
      idle_clocks(60);
    end
    // Then six to eight commands a clock on subchannel 0 for a long stretch: precharges with one to three
    // refreshes of one location at 1 CK in a row among them. At six or more a clock the full skid buffer takes
    // five and drops the rest, so the refreshes before the first lost command of a clock form a run that is
    // open at the loss and that the next clock's first precharge closes.
    for (int c = 0; c < edge_run_clocks; c++) begin
      bundle_t bundle;
      int count;
      int members;
      int at;
      bundle = '0;
      count = 6 + c % 3;
      members = 1 + (c / 3) % 3;
      at = 1 + (c / 9) % 5;
      if (at + members > count) at = count - members;
      for (int p = 0; p < count; p++) begin
        if (p >= at && p < at + members) begin
          bundle[0][p] = refresh_slot(((c / 45) % 2 == 0) ? CmdRefAb : CmdRefSb, (c / 90) % int'(Cfg.NumRanks), 1,
                                      c % int'(Cfg.NumBanksPerGroup));
        end else begin
          bundle[0][p] = refresh_slot(CmdPrePb, p % int'(Cfg.NumRanks), p % int'(Cfg.NumBankGroups), 0);
        end
      end
      bundle[1][c % 8] = refresh_slot(CmdPrePb, 0, c % int'(Cfg.NumBankGroups), 1);
      bundle_queue.push_back(bundle);
    end
    idle_clocks(60);
    // Last, bursts of eight a clock that end in a clock whose refreshes at phases 5 - m to 4 are the last
    // commands the full skid buffer takes, after which subchannel 0 is quiet for 300 clocks, so the run is
    // not closed by a later command of its subchannel (one member is due 65,535 CK later).
    for (int t = 0; t < 6; t++) begin
      int members;
      members = 1 + t % 3;
      for (int c = 0; c < 13; c++) begin
        bundle_t bundle;
        bundle = '0;
        for (int p = 0; p < 8; p++) begin
          if (c == 12 && p >= 5 - members && p <= 4) begin
            bundle[0][p] = refresh_slot((t < 3) ? CmdRefAb : CmdRefSb, t % int'(Cfg.NumRanks), 2,
                                        t % int'(Cfg.NumBanksPerGroup));
          end else begin
            bundle[0][p] = refresh_slot(CmdPrePb, p % int'(Cfg.NumRanks), p % int'(Cfg.NumBankGroups), 1);
          end
        end
        bundle[1][c % 8] = refresh_slot(CmdPrePb, 1, c % int'(Cfg.NumBankGroups), 2);
        bundle_queue.push_back(bundle);
      end
      for (int c = 0; c < 300; c++) begin
        bundle_t bundle;
        bundle = '0;
        if (c % 4 == 0) bundle[1][c % 8] = refresh_slot(CmdPrePb, 1, c % int'(Cfg.NumBankGroups), 3);
        bundle_queue.push_back(bundle);
      end
    end
    wait_bundles();
    end_capture();
    check_capture_registers();
    // the gap records of subchannel 0 and the place of every command of subchannel 0
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindGap && subch == 0 && field_a[7:0] <= 1) begin
        gaps.push_back('{index: index, first_ts: ts, source: int'(field_a[7:0])});
      end
      if (kind == KindCommand && subch == 0) begin
        member_index.push_back(index);
        member_ts.push_back(ts);
        member_refresh.push_back(field_a[4:0] == 5'(CmdRefAb) || field_a[4:0] == 5'(CmdRefSb));
      end
    end
    check(gaps.size() >= bursts, $sformatf("%0d gap records of subchannel 0 for %0d bursts that overflow its skid buffer",
                                           gaps.size(), bursts));
    // the gaps whose last decoded command of subchannel 0 before the first lost one is a refresh, which is
    // then a member of a run that is open at the loss
    open_at_loss = 0;
    foreach (gaps[g]) begin
      longint unsigned nearest;
      int at;
      at = -1;
      foreach (member_ts[m]) begin
        longint unsigned before_gap;
        before_gap = (gaps[g].first_ts - member_ts[m]) & TsMask;
        if (before_gap != 0 && before_gap < (TsMask >> 1) && (at < 0 || before_gap < nearest)) begin
          nearest = before_gap;
          at = m;
        end
      end
      if (at >= 0 && member_refresh[at]) open_at_loss++;
    end
    check(open_at_loss > 0, "no gap of subchannel 0 follows a refresh directly: the case was not built");
    // runs written after a gap record that follows their members (allowed, in their first member's form),
    // and runs whose members lie on both sides of a gap's first lost command (not allowed)
    late_runs = 0;
    across = 0;
    foreach (gaps[g]) begin
      bit late_seen;
      late_seen = 1'b0;
      foreach (member_ts[m]) begin
        longint unsigned before_gap;
        before_gap = (gaps[g].first_ts - member_ts[m]) & TsMask;
        if (before_gap != 0 && before_gap < (TsMask >> 1)) begin
          if (member_index[m] > gaps[g].index && !late_seen) begin
            late_seen = 1'b1;
            late_runs++;
          end
          // a later member of the same record stamped after the first lost command
          for (int n = m + 1; n < member_ts.size() && member_index[n] == member_index[m]; n++) begin
            longint unsigned after_gap;
            after_gap = (member_ts[n] - gaps[g].first_ts) & TsMask;
            if (after_gap < (TsMask >> 1)) begin
              across++;
              if (across <= 8) begin
                check(1'b0, $sformatf("the run of record %0d has members at 0x%0h and 0x%0h, on both sides of the first lost command 0x%0h of gap record %0d",
                                      member_index[m], member_ts[m], member_ts[n], gaps[g].first_ts, gaps[g].index));
              end
              break;
            end
          end
        end
      end
    end
    $display("gap-run: %0d gap records of subchannel 0, %0d of them with a refresh run open at the first lost command, %0d commands of it decoded, %0d gaps with a run of earlier members written after them, %0d runs across a gap, %0d runs",
             gaps.size(), open_at_loss, member_ts.size(), late_runs, across, pd_dpi_dec_count(mon_dec, CountRuns));
    check(across == 0, $sformatf("%0d runs have members on both sides of a gap's first lost command", across));
  endtask
