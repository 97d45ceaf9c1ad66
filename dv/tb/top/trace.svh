  task automatic run_random();
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    traffic = TrafficRandom;
    // two lines a clock carry about ten raw records, so wide builds get a lighter load per subchannel
    density = (NumSubch > 2) ? 440 / NumSubch : 220;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (800 / Shorten) @(posedge clk);
    system_time_load(64'h0000_0123_4567_0000 + longint'($urandom_range(1000)), 1'b0);
    repeat (900 / Shorten) @(posedge clk);
    system_time_load(64'h0000_0000_0010_0000, 1'b1);
    repeat (900 / Shorten) @(posedge clk);
    check_time_offset();
    end_capture();
    check_capture_registers();
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
    check(pd_dpi_dec_count(buf_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "readout and monitor decode different numbers of commands");
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "random traffic under the skid limit produced gaps");
    check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == 2, "expected two time-load records");
  endtask

  task automatic run_same_phase();
    traffic = TrafficSamePhase;
    density = 300;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (2000) @(posedge clk);
    end_capture();
    check_capture_registers();
    check(same_phase_pairs > 1000, $sformatf("only %0d same-phase pairs issued", same_phase_pairs));
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "same-phase traffic produced gaps");
  endtask

  task automatic run_bursts();
    traffic = TrafficBurst;
    density = 150;
    max_per_clock = 4;
    burst_percent = 30;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (3000) @(posedge clk);
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "bursts of five to eight commands produced gaps");
    check(clocks_with_burst[8] > 50 && clocks_with_burst[6] > 50,
          $sformatf("too few burst clocks: %0d with six, %0d with eight", clocks_with_burst[6],
                    clocks_with_burst[8]));
  endtask

  task automatic run_overload();
    logic [31:0] value;
    traffic = TrafficRandom;
    density = (NumSubch > 2) ? 400 / NumSubch : 200;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    apb_write(RegIrqEnable, 32'h0000_0004);
    begin_capture(32'h0);
    repeat (300 / Shorten) @(posedge clk);
    traffic = TrafficOverload;
    skid_limit = 0;
    repeat (600 / Shorten) @(posedge clk);
    traffic = TrafficRandom;
    skid_limit = SkidSafeLimit;
    repeat (300 / Shorten) @(posedge clk);
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountGapLost) > 100,
          $sformatf("overload lost only %0d commands", pd_dpi_dec_count(mon_dec, CountGapLost)));
    apb_read(RegIrqStatus, value);
    check(value[IrqGap], $sformatf("IRQ_STATUS 0x%08h: gap bit not set", value));
    check(irq, "irq_o low with the gap interrupt enabled and pending");
    apb_write(RegIrqStatus, 32'h0000_0004);
    repeat (2) @(posedge clk);
    check(!irq, "irq_o stays high after the gap bit was cleared");
  endtask

  task automatic run_ts_wrap();
    traffic = TrafficRandom;
    density = 250;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (200) @(posedge clk);
    // low 48 bits wrap about 400 clocks later, inside a block
    if (TsWidth > 48) system_time_load(64'h1234_0000_0000_0000 | ((64'h1 << 48) - 64'd3200), 1'b0);
    else system_time_load((64'h1 << 48) - 64'd3200, 1'b0);
    repeat (800) @(posedge clk);
    check_time_offset();
    // the wrap falls between phases of one clock
    system_time_load((64'h1 << 48) - 64'd5, 1'b1);
    repeat (400) @(posedge clk);
    if (TsWidth > 48) begin
      // and the full 64-bit wrap
      system_time_load(64'hFFFF_FFFF_FFFF_FF00, 1'b0);
      repeat (400) @(posedge clk);
    end
    check_time_offset();
    end_capture();
    check_capture_registers();
  endtask

  task automatic run_time_load();
    traffic = TrafficRandom;
    density = 250;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (300) @(posedge clk);
    system_time_load(64'h0000_0000_7000_0000, 1'b1);
    check_time_offset();
    repeat (300) @(posedge clk);
    // two loads in consecutive clocks
    load_value = 64'h0000_0000_0100_0000;
    load_request = 1'b1;
    @(posedge clk);
    load_value = 64'h0000_0000_0200_0000;
    load_request = 1'b1;
    repeat (3) @(posedge clk);
    repeat (300) @(posedge clk);
    // backwards, with bits above TsWidth that a 48-bit build ignores
    system_time_load(64'hDEAD_0000_0000_1000, 1'b1);
    repeat (300) @(posedge clk);
    check_time_offset();
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == 4,
          $sformatf("%0d time-load records, expected 4", pd_dpi_dec_count(mon_dec, CountTimeLoads)));
  endtask

  task automatic run_ring_wrap();
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    logic [31:0] status;
    logic [31:0] write_line;
    logic [31:0] oldest;
    traffic = TrafficFull;
    full_count = 4;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0000_0010);
    while (monitor_lines < longint'(BufferLines) * 3 / 2 + 37) @(posedge clk);
    end_capture();
    check_capture_registers();
    apb_read(RegStatus, status);
    check(status[StatusWrapped], $sformatf("STATUS 0x%08h: wrapped not set after %0d lines", status, monitor_lines));
    check(!status[StatusTriggered] && !status[StatusFrozen], $sformatf("STATUS 0x%08h: trigger flags set", status));
    apb_read(RegWriteLine, write_line);
    apb_read(RegOldestLine, oldest);
    check(oldest == ((write_line + LinesPerBlock - 1) / LinesPerBlock * LinesPerBlock) % BufferLines,
          $sformatf("OLDEST_LINE %0d is not the block after WRITE_LINE %0d", oldest, write_line));
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "eight records a clock produced gaps");
    read_buffer(1'b1, 1'b0, 1'b0, lines, first_seq, first_count);
    check(first_seq == pd_dpi_dec_count(mon_dec, CountSeq) - BufferBlocks + 1,
          $sformatf("oldest block in the buffer has seq %0d, last block %0d", first_seq,
                    pd_dpi_dec_count(mon_dec, CountSeq)));
  endtask

  task automatic run_stop_full();
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    logic [31:0] value;
    int waited;
    traffic = TrafficFull;
    full_count = 4;
    skid_limit = SkidSafeLimit;
    apb_write(RegIrqEnable, 32'h0000_0002);
    begin_capture(32'h0000_0000);
    waited = 0;
    while (!irq && waited < 4 * BufferLines) begin
      @(posedge clk);
      waited++;
    end
    check(irq, "irq_o not raised by capture done in stop mode");
    repeat (200) @(posedge clk);
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);
    apb_read(RegStatus, value);
    check(value[StatusDone] && !value[StatusCapturing] && !value[StatusWrapped],
          $sformatf("STATUS 0x%08h after the buffer filled in stop mode", value));
    apb_read(RegIrqStatus, value);
    check(value[IrqDone], $sformatf("IRQ_STATUS 0x%08h: capture-done bit not set", value));
    expect_reg(RegOldestLine, 32'h0, '1, "OLDEST_LINE in stop mode");
    read_buffer(1'b0, 1'b1, 1'b1, lines, first_seq, first_count);
    check(lines == BufferLines, $sformatf("stop mode kept %0d lines, the buffer has %0d", lines, BufferLines));
    check(pd_dpi_dec_count(buf_dec, CountGaps) == 0, "eight records a clock produced gaps");
    expect_reg(RegRecords, 32'(pd_dpi_dec_count(buf_dec, CountRecords)), '1, "RECORDS after the buffer filled");
    apb_write(RegIrqStatus, 32'h0000_0002);
    repeat (2) @(posedge clk);
    check(!irq, "irq_o stays high after capture done was cleared");
  endtask

  task automatic run_trigger();
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    longint unsigned trigger_cycle;
    longint unsigned trig_index;
    longint unsigned trig_line;
    longint unsigned depth;
    longint unsigned oldest_at_trigger;
    longint unsigned target_block;
    logic [31:0] value;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    int found;
    int waited;
    depth = 2000;
    traffic = TrafficRandom;
    density = 500;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    apb_write(RegPretrigDepth, 32'(depth));
    apb_write(RegIrqEnable, 32'h0000_0002);
    // ignored while capture is off
    apb_write(RegSwTrigger, 32'h1);
    expect_reg(RegStatus, 32'h0, 32'h0000_0002, "STATUS.triggered after a trigger with capture off");
    begin_capture(32'h0000_0010);
    while (monitor_lines < longint'(BufferLines) + 700) @(posedge clk);
    apb_read(RegStatus, value);
    check(value[StatusWrapped] && !value[StatusTriggered], $sformatf("STATUS 0x%08h before the trigger", value));

    // the trigger clock has commands at phases 0 and 7
    force_mask = 8'b1000_0001;
    force_phases = 8;
    repeat (2) @(posedge clk);
    apb_write(RegSwTrigger, 32'h1);
    trigger_cycle = apb_done_cycle;
    pd_dpi_sb_trigger(sb, 8 * trigger_cycle, (8 * trigger_cycle + offset) & TsMask, 0);
    @(posedge clk);
    check(occupancy_cycle[trigger_cycle % 64] == trigger_cycle && occupancy_ring[trigger_cycle % 64][7] &&
            occupancy_ring[trigger_cycle % 64][0],
          $sformatf("trigger clock %0d lacks commands at phases 0 and 7", trigger_cycle));
    waited = 0;
    while (!irq && waited < 8 * BufferLines) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);

    // the trigger record as the packer wrote it
    found = 0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindTrigger && found == 0) begin
        found = 1;
        trig_index = index;
        trig_line = line;
      end
    end
    check(found == 1, "no trigger record in the monitored trace");
    check(irq, "irq_o not raised by capture done after the trigger");
    apb_read(RegStatus, value);
    check(value[StatusTriggered] && value[StatusFrozen] && value[StatusDone] && !value[StatusCapturing],
          $sformatf("STATUS 0x%08h after the freeze", value));
    apb_read(RegIrqStatus, value);
    check(value[IrqTrigger] && value[IrqDone], $sformatf("IRQ_STATUS 0x%08h after the freeze", value));
    check_freeze(trig_index, trig_line, depth, oldest_at_trigger, target_block);
    read_buffer(1'b1, 1'b1, 1'b0, lines, first_seq, first_count);
    check(trig_index - first_count >= depth,
          $sformatf("frozen buffer holds %0d records before the trigger, PRETRIG_DEPTH is %0d",
                    trig_index - first_count, depth));
    check(first_seq == target_block, $sformatf("frozen buffer starts at block %0d, expected %0d", first_seq,
                                               target_block));
    check(pd_dpi_dec_count(buf_dec, CountTriggers) == 1, "the frozen buffer lacks the trigger record");
    apb_write(RegIrqStatus, 32'h0000_0003);
    repeat (2) @(posedge clk);
    check(!irq, "irq_o stays high after the trigger and done bits were cleared");
  endtask

  // trigger registers of a frozen buffer, and the block at which the freeze keeps the pre-trigger records
  task automatic check_freeze(input longint unsigned trig_index, input longint unsigned trig_line,
                              input longint unsigned depth, output longint unsigned oldest_at_trigger,
                              output longint unsigned target_block);
    expect_reg(RegTrigCount, 32'(trig_index), '1, "TRIG_COUNT");
    expect_reg(RegTrigLine, 32'(trig_line % BufferLines), '1, "TRIG_LINE");
    // the freeze keeps the pre-trigger records and stops just before their block
    oldest_at_trigger = (trig_line / LinesPerBlock >= BufferBlocks) ? trig_line / LinesPerBlock - BufferBlocks + 1 : 0;
    if (trig_index >= depth && trig_index - depth >= longint'(pd_dpi_dec_block_count(mon_dec, oldest_at_trigger))) begin
      target_block = longint'(pd_dpi_dec_block_of(mon_dec, trig_index - depth));
    end else begin
      target_block = oldest_at_trigger;
    end
    expect_reg(RegOldestLine, 32'((target_block * LinesPerBlock) % BufferLines), '1,
               "OLDEST_LINE after the freeze (block of the first pre-trigger record)");
    expect_reg(RegWriteLine, 32'((target_block * LinesPerBlock) % BufferLines), '1,
               "WRITE_LINE after the freeze (just before that block)");
  endtask

  task automatic run_reset_mid();
    logic [31:0] early_value;
    longint unsigned first_value;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    bundle_t first;
    traffic = TrafficRandom;
    density = 300;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (700) @(posedge clk);

    // asynchronous assertion between edges, tap still driven
    #3;
    rst_ni = 1'b0;
    monitor_on = 1'b0;
    log_on = 1'b0;
    finish_monitor(1'b0, 1'b1);
    repeat (5) @(posedge clk);

    // the first clock after reset: a CTRL write, a tap command on each subchannel and a load
    #1;
    pd_dpi_sb_reset(sb);
    pd_dpi_dec_begin(mon_dec, 1, 0, 0);
    pd_dpi_dec_reference(mon_dec, 0);
    capture_offset_known = 1'b0;
    capture_offset = 0;
    capture_reference = 0;
    monitor_lines = 0;
    open_pending = 1'b0;
    shadow.delete();
    first = '0;
    for (int s = 0; s < NumSubch; s++) begin
      first[s][0] = make_slot(CmdPrePb);
      first[s][5] = make_slot(CmdRefAb);
    end
    bundle_queue.delete();
    bundle_queue.push_back(first);
    first_value = 64'h0000_0000_00C0_0000;
    load_value = first_value;
    load_request = 1'b1;
    monitor_on = 1'b1;
    log_on = 1'b1;
    log_optional = 1'b1;
    @(posedge clk);
    rst_ni <= 1'b1;
    ctrl_value = codec_bits() | 32'h1;
    apb_write(RegCtrl, ctrl_value);
    log_optional = 1'b0;
    repeat (3) @(posedge clk);
    check(offset == first_value, "testbench offset after the first-clock load");
    expect_reg(RegId, IdValue, '1, "ID after reset");
    expect_reg(RegCtrl, codec_bits() | 32'h1, 32'h3F, "CTRL after the first-clock write");
    expect_reg(RegStatus, 32'h1, 32'h1F, "STATUS after the first-clock write");
    check_time_offset();
    repeat (500) @(posedge clk);
    end_capture();
    check_capture_registers();
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);

    // a reset with a read already in its setup phase, taken in the first clock after reset
    apb_write(RegPretrigDepth, 32'h55);
    #3;
    rst_ni = 1'b0;
    fork
      apb_read(RegPretrigDepth, early_value);
    join_none
    repeat (4) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    while (apb_busy) @(posedge clk);
    check(early_value == 32'h0, $sformatf("read set up during reset returned 0x%08h, PRETRIG_DEPTH resets to zero",
                                          early_value));
    expect_reg(RegId, IdValue, '1, "ID after the second reset");
  endtask

  task automatic run_registers();
    logic [31:0] value;
    bit slverr;
    logic [31:0] feature0;
    logic [31:0] feature1;
    feature0 = 32'(Cfg.NumSubch - 1) | (32'(Cfg.NumRanks - 1) << 4) | (32'(Cfg.NumBankGroups - 1) << 8) |
               (32'(Cfg.NumBanksPerGroup == 4) << 11) | (32'(Cfg.TsWidth) << 12) |
               (32'(Cfg.TrigStates - 1) << 19) | (32'(Cfg.TrigComparators - 1) << 23) |
               (32'(Cfg.HasCodec) << 28) | (32'(Cfg.HasChecker) << 29) | (32'(Cfg.HasStats) << 30) |
               (32'(Cfg.HasAxiDrain) << 31);
    feature1 = 32'(Cfg.TopK) | (32'(Cfg.VictimDepth) << 7) | (32'(Cfg.BufferKiB) << 11) |
               (32'(Cfg.AxiDataWidth / 256) << 22) | (32'(NumLanes) << 24);
    expect_reg(RegId, IdValue, '1, "ID");
    expect_reg(RegFeature0, feature0, '1, "FEATURE0");
    expect_reg(RegFeature1, feature1, '1, "FEATURE1");
    expect_reg(RegCtrl, 32'h0, '1, "CTRL reset value");
    expect_reg(RegStatus, 32'h0, '1, "STATUS reset value");
    expect_reg(RegRecords, 32'h0, '1, "RECORDS reset value");
    expect_reg(RegTimeOffsetLo, 32'h0, '1, "TIME_OFFSET_LO reset value");
    // checker registers read as zero in a build without the checker
    expect_reg(RegRuleEnableLo, Cfg.HasChecker ? 32'hFFFF_FFFF : 32'h0, '1, "RULE_ENABLE_LO reset value");
    expect_reg(RegRuleEnableHi, Cfg.HasChecker ? 32'h0000_07FF : 32'h0, '1, "RULE_ENABLE_HI reset value");
    expect_reg(RegMarginMaskLo, Cfg.HasChecker ? 32'hFFFF_FFFF : 32'h0, '1, "MARGIN_MASK_LO reset value");
    expect_reg(RegMarginMaskHi, Cfg.HasChecker ? 32'h0000_07FF : 32'h0, '1, "MARGIN_MASK_HI reset value");
    for (int n = 0; n < NumTimingRegs; n += 7) begin
      expect_reg(RegTiming0 + 16'(4 * n), 32'h0, '1, $sformatf("TIMING%0d reset value", n));
      apb_write(RegTiming0 + 16'(4 * n), 32'hABCD_0000 | 32'(n * 37));
      expect_reg(RegTiming0 + 16'(4 * n), Cfg.HasChecker ? 32'(n * 37) : 32'h0, '1,
                 $sformatf("TIMING%0d keeps 16 bits", n));
    end
    apb_write(RegPretrigDepth, 32'hFF12_3456);
    expect_reg(RegPretrigDepth, 32'h0012_3456, '1, "PRETRIG_DEPTH keeps 24 bits");
    apb_write(RegIrqEnable, 32'hFFFF_FFFF);
    expect_reg(RegIrqEnable, 32'h0000_007F, '1, "IRQ_ENABLE keeps its seven bits");
    check(!irq, "irq_o high with no status bit set");
    apb_write(RegIrqEnable, 32'h0);
    expect_reg(RegSwTrigger, 32'h0, '1, "SW_TRIGGER reads zero");
    apb_transfer(1'b0, 16'h0FF0, '0, value, slverr);
    check(slverr && value == 0, $sformatf("read of an empty address: PSLVERR %0d data 0x%08h", slverr, value));
    apb_transfer(1'b1, 16'h0FF0, 32'h1234_5678, value, slverr);
    check(slverr, "write to an empty address completes without PSLVERR");
    apb_transfer(1'b0, 16'h000C, '0, value, slverr);
    check(slverr && value == 0, $sformatf("read of 0x000C: PSLVERR %0d data 0x%08h", slverr, value));
    apb_write(RegCtrl, 32'h0000_0001);
    apb_write(RegCtrl, 32'h0000_0003);
    expect_reg(RegCtrl, 32'h0000_0001, 32'h0000_0003, "CTRL codec bit written while capturing");
    apb_write(RegCtrl, 32'h0000_0000);
    repeat (20) @(posedge clk);
  endtask
