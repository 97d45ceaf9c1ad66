  // Every source of the trace at once: dense random traffic on every subchannel
  // with overload phases that drop at the skid buffers, timing registers that
  // make violations on both subchannels, a sequencer that writes records on
  // ACTs, on violation events and on timeouts, statistics windows that dump,
  // and time loads in the clocks of command slots and window closes. In AXI
  // mode the bus is held until the packer is held and the trace FIFOs drop,
  // and in on-chip mode the stop mode fills the ring. The monitor's decoder
  // checks that every command is decoded once or counted in a gap, and that
  // the records of all sources come in order of internal time.
  localparam int BoundaryWindow = 1024;
  localparam int BoundaryPhase = 600;

  typedef struct {
    longint unsigned violations [NumSubch];
    longint unsigned gaps [5];
    longint unsigned lost [5];
    longint unsigned seq_records;
    longint unsigned seq_slot_records;
    longint unsigned hotrows;
    longint unsigned topks;
    longint unsigned loads;
    longint unsigned busy_clocks;
  } boundary_counts_t;

  // records of the trace by source, and the tap clocks that hold side records of two or more kinds
  function automatic boundary_counts_t boundary_count(chandle dec);
    boundary_counts_t counts;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    bit [4:0] sources [longint unsigned];
    counts.seq_records = 0;
    counts.seq_slot_records = 0;
    counts.hotrows = 0;
    counts.topks = 0;
    counts.loads = 0;
    counts.busy_clocks = 0;
    foreach (counts.violations[s]) counts.violations[s] = 0;
    foreach (counts.gaps[g]) begin
      counts.gaps[g] = 0;
      counts.lost[g] = 0;
    end
    while (pd_dpi_dec_pop(dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      int source;
      source = -1;
      case (kind)
        KindViolation: begin
          if (subch < NumSubch) counts.violations[subch]++;
        end
        KindGap: begin
          counts.gaps[field_a[7:0] % 5]++;
          counts.lost[field_a[7:0] % 5] += field_a[39:8];
          source = 0;
        end
        KindTimeLoad: begin
          counts.loads++;
          source = 1;
        end
        KindTrigger: begin
          if (field_a[7:0] != 0) begin
            counts.seq_records++;
            if (field_a[39]) counts.seq_slot_records++;
          end
          source = 2;
        end
        KindHotrow: begin
          counts.hotrows++;
          source = 3;
        end
        KindTopk: begin
          counts.topks++;
          source = 4;
        end
        default: ;
      endcase
      if (source >= 0) begin
        longint unsigned clock;
        clock = field_c / 8;
        if (!sources.exists(clock)) sources[clock] = '0;
        sources[clock][source] = 1'b1;
      end
    end
    foreach (sources[clock]) begin
      if ($countones(sources[clock]) >= 2) counts.busy_clocks++;
    end
    return counts;
  endfunction

  // a comparator on ACT, every fifth ACT, any violation event, and a timeout of 50 steps, all writing records
  task automatic boundary_sequencer();
    apb_write(TrigBase + 16'(Comparator0), 32'h1F);
    apb_write(TrigBase + 16'(Comparator0 + 'hC), 32'(CmdAct));
    apb_write(TrigBase + 16'(Comparator0 + 'h18), 32'h8);
    apb_write(TrigBase + 16'(ViolSel0), 32'hFFFF_FFFF);
    apb_write(TrigBase + 16'(ViolSel0 + 4), 32'h0000_07FF);
    apb_write(TrigBase + 16'(State0 + 'h00), 32'h1);
    apb_write(TrigBase + 16'(State0 + 'h04), 32'(CondComparator));
    apb_write(TrigBase + 16'(State0 + 'h08), 32'd5);
    apb_write(TrigBase + 16'(State0 + 'h0C), 32'(ActionRecord));
    apb_write(TrigBase + 16'(State0 + 'h14), 32'(CondViolation));
    apb_write(TrigBase + 16'(State0 + 'h18), 32'd1);
    apb_write(TrigBase + 16'(State0 + 'h1C), 32'(ActionRecord));
    apb_write(TrigBase + 16'(State0 + 'h20), 32'd50);
    apb_write(TrigBase + 16'(State0 + 'h24), 32'(ActionRecord));
    apb_write(TrigBase + 16'(SeqCtrl), 32'h1);
  endtask

  // one phase of traffic; a time load lands in the clock of a window close, with commands in its slots
  task automatic boundary_phase(input traffic_e shape, input int clocks, input longint unsigned window_start);
    longint unsigned close;
    traffic = shape;
    skid_limit = (shape == TrafficOverload) ? 0 : SkidSafeLimit;
    close = window_start + ((cycle - window_start) / BoundaryWindow + 1) * BoundaryWindow;
    if (close + 4 < cycle + longint'(clocks)) begin
      while (cycle + 2 < close) @(posedge clk);
      system_time_load((8 * cycle + offset + 64'd40000 + longint'($urandom_range(999))) & TsMask, 1'b1);
    end
    repeat (clocks) @(posedge clk);
  endtask

  // The sequencer's timeout writes a record every 50 steps while it is armed, so it is disarmed before the
  // trace is drained.
  task automatic boundary_disarm();
    apb_write(TrigBase + 16'(SeqCtrl), 32'h0);
    repeat (20) @(posedge clk);
  endtask

  task automatic run_boundary_stress();
    string mode;
    boundary_counts_t counts;
    longint unsigned window_start;
    longint unsigned counted;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    logic [31:0] value;
    int waited;
    if (!$value$plusargs("mode=%s", mode)) mode = "axi";
    check(mode == "axi" || mode == "stop", $sformatf("unknown +mode=%s", mode));
    check(NumSubch > 1 && Cfg.HasChecker && Cfg.HasStats, "the boundary test needs two subchannels, the checker and the statistics");
    for (int n = 0; n < NumTimingRegs; n++) begin
      apb_write(RegTiming0 + 16'(4 * n), 32'(4 + n % 9));
    end
    for (int rule = 0; rule < NumRules; rule++) begin
      apb_write(RegViolCount0 + 16'(4 * rule), 32'h0);
    end
    apb_write(TrigBase + 16'(SeqRecordsLost), 32'h0);
    apb_write(StatsBase + 16'(StatsWindow), 32'(BoundaryWindow));
    boundary_sequencer();
    density = 350;
    max_per_clock = 5;

    if (mode == "axi") begin
      axi_bus(20, 20, 20, 2, 40);
      axi_program(axi_ring_at(9), 4 * 1024 * 1024, 1'b0, 0);
      axi_begin((32'h1 << CtrlChecker) | (32'h1 << CtrlStats));
    end else begin
      // Only the ACT rules are checked, because violation records of every rule would fill the 64 KiB ring
      // before the first window closes.
      apb_write(RegRuleEnableLo, (32'h1F << 15) | (32'h1 << 24) | (32'h1 << 28));
      apb_write(RegRuleEnableHi, 32'h0);
      apb_write(RegIrqEnable, 32'h1 << IrqDone);
      begin_capture((32'h1 << CtrlChecker) | (32'h1 << CtrlStats));
    end
    window_start = apb_done_cycle + 1;

    if (mode == "axi") begin
      // the bus held until the staging SRAM is full and the packer held, then for an overload phase more
      for (int round = 0; round < 3; round++) begin
        bit round_held;
        axi_mem.hold_aw = 1'b1;
        axi_mem.hold_w = 1'b1;
        round_held = 1'b0;
        waited = 0;
        while (!round_held && waited < 40) begin
          boundary_phase(waited % 3 == 2 ? TrafficOverload : TrafficRandom, BoundaryPhase / 3, window_start);
          apb_read(RegDrainStatus, value);
          round_held = value[DrainHeld];
          waited++;
        end
        check(round_held, $sformatf("round %0d: DRAIN_STATUS never showed the packer held with the bus stalled",
                                    round));
        boundary_phase(TrafficOverload, BoundaryPhase / 2, window_start);
        axi_mem.hold_aw = 1'b0;
        axi_mem.hold_w = 1'b0;
        boundary_phase(TrafficRandom, BoundaryPhase, window_start);
        boundary_phase(TrafficOverload, BoundaryPhase / 4, window_start);
      end
      boundary_disarm();
      axi_end();
      axi_report("boundary");
    end else begin
      // light traffic until the first dump is written, then overload bursts until the ring is full
      density = 100;
      boundary_phase(TrafficRandom, BoundaryWindow + BoundaryPhase / 2, window_start);
      waited = 0;
      while (dut.capturing && waited < 400) begin
        boundary_phase(waited % 2 == 0 ? TrafficOverload : TrafficRandom, waited % 2 == 0 ? 40 : 200, window_start);
        waited++;
      end
      check(!dut.capturing, "capture still on after 400 phases of traffic in stop mode");
      boundary_disarm();
      repeat (200) @(posedge clk);
      traffic = TrafficIdle;
      drain();
      finish_monitor(1'b0, 1'b1);
    end
    counted = 0;
    for (int rule = 0; rule < NumRules; rule++) begin
      apb_read(RegViolCount0 + 16'(4 * rule), value);
      counted += value;
    end
    counts = boundary_count(mon_dec);
    $display("boundary: %0d commands decoded, %0d lost in skid gaps and %0d in trace FIFO gaps",
             pd_dpi_dec_count(mon_dec, CountMatched), counts.lost[0], counts.lost[1]);
    $display("boundary: side records lost by gap records: %0d violation, %0d trigger and time-load, %0d statistics",
             counts.lost[2], counts.lost[3], counts.lost[4]);
    $display("boundary: %0d and %0d violation records on subchannels 0 and 1, %0d counted, %0d sequencer records (%0d at the clock slot), %0d hot-row and %0d top-k records, %0d time loads",
             counts.violations[0], counts.violations[1], counted, counts.seq_records, counts.seq_slot_records,
             counts.hotrows, counts.topks, counts.loads);
    $display("boundary: %0d tap clocks hold gap, time-load, trigger or statistics records of two or more kinds",
             counts.busy_clocks);
    for (int s = 0; s < 2; s++) begin
      check(counts.violations[s] > 0, $sformatf("no violation record on subchannel %0d", s));
    end
    check(counts.gaps[0] > 0, "no skid gap record");
    check(counts.seq_records > 0 && counts.seq_slot_records > 0,
          $sformatf("%0d sequencer records, %0d at the clock slot", counts.seq_records, counts.seq_slot_records));
    check(counts.hotrows > 0 && counts.topks > 0,
          $sformatf("%0d hot-row and %0d top-k records", counts.hotrows, counts.topks));
    check(counts.loads > 0, "no time-load record");
    check(counted >= longint'(counts.violations[0] + counts.violations[1]),
          "VIOL_COUNT totals fewer pairs than violation records in the trace");

    if (mode == "axi") begin
      check(counts.gaps[1] > 0, "no trace FIFO gap record while the packer was held");
      // the trace was drained before the software stop, so every side loss has its gap record
      apb_read(RegSideDrops, value);
      check(value == 32'(pd_dpi_dec_count(mon_dec, CountSideLost)),
            $sformatf("SIDE_DROPS %0d, side gap records count %0d", value, pd_dpi_dec_count(mon_dec, CountSideLost)));
      apb_read(RegHoldClocks, value);
      check(value > 0, "HOLD_CLOCKS reads zero after the bus was held");
      axi_check_pointers();
      axi_check_sent(axi_mem.acked_bytes / 64);
      axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
      check(pd_dpi_dec_count(axi_dec, CountGapLost) == pd_dpi_dec_count(mon_dec, CountGapLost),
            "memory and monitor count different losses");
      check(pd_dpi_dec_count(axi_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
            "memory and monitor decode different numbers of commands");
    end else begin
      apb_read(RegStatus, value);
      check(value[StatusDone] && !value[StatusCapturing] && !value[StatusWrapped],
            $sformatf("STATUS 0x%08h after the buffer filled in stop mode", value));
      read_buffer(1'b0, 1'b1, 1'b1, lines, first_seq, first_count);
      check(lines == BufferLines, $sformatf("stop mode kept %0d lines, the buffer has %0d", lines, BufferLines));
      expect_reg(RegRecords, 32'(pd_dpi_dec_count(buf_dec, CountRecords)), '1, "RECORDS after the buffer filled");
    end
  endtask
