  // AXI drain: BREADY from reset on, the clamped pre-trigger blocks, the threshold level, the idle flush and a
  // software stop with the packer held

  // BREADY in every clock: low in reset and in the first clock after it, high from the second on
  bit bready_watch;
  longint unsigned bready_clocks;
  longint unsigned bready_low;
  longint unsigned bready_high_in_reset;
  longint unsigned bready_high_first;

  initial begin
    string name;
    bready_watch = $value$plusargs("test=%s", name) && name == "top_axi_bready";
  end

  always @(posedge clk) begin
    if (bready_watch) begin
      bready_clocks++;
      if (!rst_ni) begin
        if (axi_req.b_ready !== 1'b0) begin
          bready_high_in_reset++;
          check(1'b0, $sformatf("BREADY %b in reset", axi_req.b_ready));
        end
      end else if (cycle == 0) begin
        if (axi_req.b_ready !== 1'b0) begin
          bready_high_first++;
          check(1'b0, $sformatf("BREADY %b in the first clock after reset", axi_req.b_ready));
        end
      end else if (axi_req.b_ready !== 1'b1) begin
        bready_low++;
        check(1'b0, $sformatf("BREADY %b in clock %0d after reset", axi_req.b_ready, cycle));
      end
    end
  end

  // the power-on reset, a capture, a reset with bursts outstanding, a capture after it and a reset while idle
  task automatic run_axi_bready();
    int waited;
    axi_bus(10, 10, 10, 2, 40);
    axi_program(axi_ring_at(12), 64 * 1024, 1'b0, 0);
    axi_light_traffic();
    axi_begin(32'h0);
    repeat (600) @(posedge clk);
    axi_end();

    axi_bus(0, 60, 0, 1, 1);
    axi_mem.hold_b = 1'b1;
    axi_program(axi_ring_at(12), 64 * 1024, 1'b0, 0);
    traffic = TrafficFull;
    full_count = 3;
    skid_limit = SkidSafeLimit;
    axi_begin(32'h0);
    waited = 0;
    while (axi_mem.outstanding < 4 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(axi_mem.outstanding >= 4, $sformatf("only %0d bursts outstanding before the reset", axi_mem.outstanding));
    #3;
    rst_ni = 1'b0;
    monitor_on = 1'b0;
    log_on = 1'b0;
    traffic = TrafficIdle;
    finish_monitor(1'b0, 1'b1);
    repeat (5) @(posedge clk);
    axi_mem.hold_b = 1'b0;
    rst_ni <= 1'b1;
    repeat (20) @(posedge clk);

    axi_bus(10, 10, 10, 2, 40);
    axi_program(axi_ring_at(13), 64 * 1024, 1'b0, 0);
    axi_light_traffic();
    axi_begin(32'h0);
    repeat (600) @(posedge clk);
    axi_end();
    reset_dut(3);
    repeat (20) @(posedge clk);
    $display("BREADY: %0d clocks checked, high in %0d clocks of reset and in %0d first clocks after it, low in %0d later clocks",
             bready_clocks, bready_high_in_reset, bready_high_first, bready_low);
  endtask

  // The trigger mode keeps the block of the record PRETRIG_DEPTH records before the trigger, or, with that
  // record gone from a ring of four blocks, the oldest block within reach and DRAIN_STATUS.clamped.
  task automatic run_axi_clamped();
    logic [31:0] value;
    longint unsigned depth;
    longint unsigned acked_start;
    longint unsigned total;
    longint unsigned first;
    longint unsigned trig_index;
    longint unsigned trig_line;
    longint unsigned kept;
    longint unsigned reach;
    longint unsigned trigger_cycle;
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
    apb_write(RegIrqEnable, 32'h1 << IrqDone);
    for (int part = 0; part < 2; part++) begin
      depth = (part == 0) ? 64'h00FF_FFFF : 64'd300;
      axi_bus(5, 5, 5, 2, 30);
      axi_program(axi_ring_at(14 + part), 16 * 1024, 1'b0, 0);
      reach = axi_size / 4096;
      if (reach > longint'(Cfg.BufferKiB) / 4) reach = longint'(Cfg.BufferKiB) / 4;
      apb_write(RegPretrigDepth, 32'(depth));
      apb_write(RegIrqStatus, 32'hFFFF_FFFF);
      traffic = TrafficRandom;
      density = 100;
      max_per_clock = 5;
      skid_limit = SkidSafeLimit;
      axi_begin(32'h1 << CtrlMode);
      acked_start = axi_mem.acked_bytes;
      waited = 0;
      while (axi_mem.acked_bytes - acked_start < 2 * axi_size + 3000 && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      check(axi_mem.acked_bytes - acked_start >= 2 * axi_size, "the memory ring did not wrap twice before the trigger");
      apb_write(RegSwTrigger, 32'h1);
      trigger_cycle = apb_done_cycle;
      pd_dpi_sb_trigger(sb, 8 * trigger_cycle, (8 * trigger_cycle + offset) & TsMask, 0);
      waited = 0;
      while (!irq && waited < 40000) begin
        @(posedge clk);
        waited++;
      end
      check(irq, "irq_o not raised by capture done after the trigger");
      repeat (200) @(posedge clk);
      traffic = TrafficIdle;
      drain();
      finish_monitor(1'b0, 1'b1);
      axi_wait_idle(20000);
      axi_report(part == 0 ? "clamped" : "kept depth");
      found = 0;
      while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
        if (kind == KindTrigger && found == 0) begin
          found = 1;
          trig_index = index;
          trig_line = line;
        end
      end
      check(found == 1, "no trigger record in the monitored trace");
      total = (axi_mem.acked_bytes - acked_start) / 64;
      apb_read(RegDrainStatus, value);
      if (part == 0) begin
        kept = trig_line / LinesPerBlock - (reach - 1);
        check(value[DrainClamped] && value[DrainWrapped],
              $sformatf("DRAIN_STATUS 0x%08h with PRETRIG_DEPTH %0d beyond the ring", value, depth));
      end else begin
        kept = longint'(pd_dpi_dec_block_of(mon_dec, trig_index - depth));
        check(!value[DrainClamped] && value[DrainWrapped],
              $sformatf("DRAIN_STATUS 0x%08h with PRETRIG_DEPTH %0d inside the ring", value, depth));
      end
      // the block before the kept one is the last, filled to its end
      check(total == LinesPerBlock * (kept + reach),
            $sformatf("%0d lines acknowledged, expected blocks %0d to %0d (trigger in line %0d, record %0d)", total,
                      kept, kept + reach - 1, trig_line, trig_index));
      first = (total > axi_size / 64) ? (total - axi_size / 64 + LinesPerBlock - 1) / LinesPerBlock * LinesPerBlock : 0;
      check(first == LinesPerBlock * kept, $sformatf("memory ring read from line %0d, kept block %0d", first, kept));
      axi_read_ring(first, total - first, first != 0, 1'b1);
      check(pd_dpi_dec_count(axi_dec, CountTriggers) == 1, "the frozen memory ring lacks the trigger record");
      $display("trigger record %0d in line %0d, kept block %0d, %0d records before it (PRETRIG_DEPTH %0d)",
               trig_index, trig_line, kept, trig_index - pd_dpi_dec_count(axi_dec, CountFirstCount), depth);
      ctrl_value = 32'h0;
      apb_write(RegCtrl, ctrl_value);
    end
  endtask

  // IRQ_STATUS.ring_threshold at the unread amount, one line below and one line above it, with the read
  // pointer on the write pointer's lap and on the lap before
  task automatic axi_threshold_level(input logic [31:0] read_ptr, input longint unsigned unread);
    logic [31:0] value;
    apb_write(RegReadPtr, read_ptr);
    for (int step = -1; step <= 1; step++) begin
      longint threshold;
      threshold = longint'(unread) + 64 * step;
      if (threshold <= 0) continue;
      apb_write(RegThreshold, 32'(threshold));
      apb_write(RegIrqStatus, 32'h1 << IrqRingThreshold);
      apb_read(RegIrqStatus, value);
      check(value[IrqRingThreshold] == (longint'(unread) >= threshold),
            $sformatf("IRQ_STATUS 0x%08h with THRESHOLD %0d and %0d bytes unread (READ_PTR 0x%08h)", value, threshold,
                      unread, read_ptr));
    end
  endtask

  task automatic run_axi_threshold();
    logic [31:0] value;
    logic [31:0] write_ptr;
    longint unsigned read_lines;
    longint unsigned offset_bytes;
    int rounds;
    axi_bus(5, 5, 5, 2, 30);
    axi_program(axi_ring_at(16), 8 * 1024, 1'b1, 100);
    apb_write(RegThreshold, 32'h0);
    axi_light_traffic();
    axi_begin(32'h0);
    axi_decode_begin(1'b1);
    read_lines = 0;
    rounds = 0;
    while (axi_mem.acked_bytes < 3 * axi_size / 2 + 1000 && rounds < 200) begin
      repeat (100) @(posedge clk);
      axi_fifo_read(read_lines);
      rounds++;
    end
    traffic = TrafficIdle;
    repeat (100 + 64 + 16 * 16 + 300) @(posedge clk);
    axi_fifo_read(read_lines);
    apb_read(RegWritePtr, write_ptr);
    offset_bytes = longint'(write_ptr[29:0]);
    $display("threshold: WRITE_PTR 0x%08h after %0d lines", write_ptr, read_lines);
    check(read_lines > axi_size / 64, "the ring did not wrap before the threshold checks");

    // same lap, five lines unread, or the other lap with three lines of the ring free
    if (offset_bytes >= 5 * 64) begin
      axi_threshold_level({write_ptr[31], 1'b0, 30'(offset_bytes - 5 * 64)}, 5 * 64);
    end else begin
      axi_threshold_level({~write_ptr[31], 1'b0, 30'(axi_size + offset_bytes - 5 * 64)}, 5 * 64);
    end
    if (offset_bytes + 3 * 64 < axi_size) begin
      axi_threshold_level({~write_ptr[31], 1'b0, 30'(offset_bytes + 3 * 64)}, axi_size - 3 * 64);
    end else begin
      axi_threshold_level({write_ptr[31], 1'b0, 30'(offset_bytes + 3 * 64 - axi_size)}, axi_size - 3 * 64);
    end
    axi_threshold_level(write_ptr & 32'hBFFF_FFC0, 0);
    apb_write(RegThreshold, 32'h0);
    apb_write(RegIrqStatus, 32'h1 << IrqRingThreshold);
    expect_reg(RegIrqStatus, 32'h0, 32'h1 << IrqRingThreshold, "IRQ_STATUS.ring_threshold with THRESHOLD zero");

    stop_capture();
    repeat (QuietClocks) @(posedge clk);
    finish_monitor(1'b0, 1'b0);
    rounds = 0;
    forever begin
      axi_fifo_read(read_lines);
      apb_read(RegDrainStatus, value);
      if (!value[DrainBusy] || rounds > 200) break;
      repeat (50) @(posedge clk);
      rounds++;
    end
    axi_fifo_read(read_lines);
    check(!value[DrainBusy], $sformatf("DRAIN_STATUS 0x%08h: still busy after the stop", value));
    axi_decode_finish(1'b0, 1'b0);
    axi_report("threshold");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
  endtask

  // With the channels ready, the last beat of an idle-timeout flush is sent within 64 clocks and one a beat of
  // the timeout's expiry, TIMEOUT clocks after the last burst before it.
  task automatic run_axi_flush_time();
    localparam int Timeout = 300;
    int first_burst;
    int flush_start;
    longint unsigned expiry;
    longint unsigned flush_beats;
    longint unsigned taken;
    int flushes;
    axi_bus(0, 0, 0, 2, 20);
    axi_program(axi_ring_at(17), 64 * 1024, 1'b0, Timeout);
    axi_light_traffic();
    axi_begin(32'h0);
    flushes = 0;
    for (int round = 0; round < 4; round++) begin
      axi_light_traffic();
      repeat (400 + 150 * round) @(posedge clk);
      first_burst = axi_mem.burst_log.size();
      traffic = TrafficIdle;
      repeat (Timeout + 64 + 16 * 16 + 200) @(posedge clk);

      // the flush follows the first pause of TIMEOUT clocks between bursts
      flush_start = -1;
      for (int i = (first_burst > 0) ? first_burst - 1 : 0; i + 1 < axi_mem.burst_log.size(); i++) begin
        if (axi_mem.burst_log[i+1].clock - axi_mem.burst_log[i].clock >= Timeout) begin
          flush_start = i + 1;
          break;
        end
      end
      if (flush_start < 0) begin
        check(1'b0, $sformatf("round %0d: no burst after a pause of %0d clocks", round, Timeout));
        continue;
      end
      expiry = axi_mem.burst_log[flush_start-1].clock + Timeout;
      flush_beats = 0;
      for (int i = flush_start; i < axi_mem.burst_log.size(); i++) flush_beats += axi_mem.burst_log[i].len + 1;
      taken = axi_mem.last_beat_clock - expiry;
      $display("idle flush %0d: %0d bursts of %0d beats, the last beat %0d clocks after the timeout expired", round,
               axi_mem.burst_log.size() - flush_start, flush_beats, taken);
      // one clock of slack for the order of the testbench's and the memory's processes at an edge
      check(axi_mem.last_beat_clock <= expiry + 64 + flush_beats + 1,
            $sformatf("round %0d: the flush's last beat came %0d clocks after the timeout expired, limit %0d", round,
                      taken, 64 + flush_beats));
      check(axi_mem.acked_bytes / 64 == monitor_lines && !open_line_used(),
            $sformatf("round %0d: %0d lines acknowledged after the flush, the packer closed %0d", round,
                      axi_mem.acked_bytes / 64, monitor_lines));
      flushes++;
    end
    check(flushes == 4, $sformatf("%0d idle flushes measured of 4", flushes));
    axi_end();
    axi_check_flush_time();
    axi_report("flush time");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
  endtask

  // software stop while the bus holds the drain and the packer, with refresh runs open
  longint unsigned stop_held_refreshes;
  bit stop_held_feeding;
  bit stop_held_done;

  always @(posedge clk) begin
    if (rst_ni && tap[0][0].valid && (int'(tap[0][0].cmd) == CmdRefAb || int'(tap[0][0].cmd) == CmdRefSb)) begin
      stop_held_refreshes++;
    end
  end

  // refreshes of subchannel 0 every period clocks, four ACTs a clock on subchannel 1 to fill the staging SRAM
  task automatic stop_held_feed(input int step, input int period);
    longint unsigned k;
    k = 0;
    while (stop_held_feeding) begin
      while (bundle_queue.size() < 4) begin
        bundle_t bundle;
        bundle = '0;
        if (k % period == 0) begin
          bundle[0][0] = refresh_slot(step == 1 ? CmdRefSb : CmdRefAb, step == 0 ? int'(k / period) % Cfg.NumRanks : 0,
                                      1, step == 1 ? int'(k / period) % Cfg.NumBanksPerGroup : 0);
        end
        for (int p = 0; p < 8; p += 2) begin
          bundle[1][p] = refresh_slot(CmdAct, 0, p / 2 % Cfg.NumBankGroups, int'(k % Cfg.NumBanksPerGroup));
          bundle[1][p].addr = pd_addr_t'($urandom_range(18'h3FFFF));
        end
        bundle_queue.push_back(bundle);
        k++;
      end
      @(posedge clk);
    end
  endtask

  // software reads the fifo ring up to WRITE_PTR until the drain is idle after the end of capture
  task automatic stop_held_read_fifo(inout longint unsigned read_lines);
    logic [31:0] status;
    int rounds;
    rounds = 0;
    forever begin
      axi_fifo_read(read_lines);
      apb_read(RegDrainStatus, status);
      if ((stop_held_done && !status[DrainBusy]) || rounds > 2000) break;
      repeat (8) @(posedge clk);
      rounds++;
    end
    axi_fifo_read(read_lines);
    check(!status[DrainBusy], $sformatf("DRAIN_STATUS 0x%08h: fifo ring still busy after the end of capture", status));
  endtask

  // The drain is held by AWREADY and WREADY (+hold_mode=bus), by BVALID (bresp) or by a fifo ring left unread
  // (fifo). It is released +hold clocks after the clear, and the clear falls in the +members-th member spacing of
  // a run. With +hold=-1 the fifo ring is left unread for 2,000 clocks, in which capture must stay on.
  task automatic run_axi_stop_held();
    string mode;
    int hold;
    int members;
    int step;
    int period;
    int run_length;
    int waited;
    logic [31:0] value;
    logic [31:0] drain_at_stop;
    longint unsigned stop_cycle;
    longint unsigned done_cycle;
    longint unsigned release_cycle;
    longint unsigned read_lines;
    longint unsigned commands_at_stop;
    longint unsigned refreshes_at_stop;
    longint unsigned held_cycle;
    bit held_seen;
    check(codec_on && NumSubch > 1, "the held-stop test needs +codec and two subchannels");
    if (!$value$plusargs("hold_mode=%s", mode)) mode = "bus";
    if (!$value$plusargs("hold=%d", hold)) hold = 16;
    if (!$value$plusargs("members=%d", members)) members = 1;
    if (!$value$plusargs("step=%d", step)) step = 1;
    period = 12;
    run_length = step == 0 ? int'(Cfg.NumRanks) : (step == 1 ? int'(Cfg.NumBanksPerGroup) : 17);
    check(members >= 1 && members <= run_length, $sformatf("+members=%0d outside a run of %0d", members, run_length));

    // bus held from the start of capture
    axi_bus(0, 0, 0, 2, 20);
    axi_mem.hold_aw = mode == "bus";
    axi_mem.hold_w = mode == "bus";
    axi_mem.hold_b = mode == "bresp";
    if (mode == "fifo") axi_program(axi_ring_at(21), 16 * 1024, 1'b1, 0);
    else axi_program(axi_ring_at(20), 512 * 1024, 1'b0, 0);
    traffic = TrafficIdle;
    axi_begin(32'h0);
    if (mode == "fifo") axi_decode_begin(1'b1);
    read_lines = 0;
    stop_held_refreshes = 0;
    stop_held_done = 1'b0;
    stop_held_feeding = 1'b1;
    fork
      stop_held_feed(step, period);
    join_none

    // wait for the packer to be held
    held_seen = 1'b0;
    waited = 0;
    while (!held_seen && waited < 60000) begin
      repeat (16) @(posedge clk);
      waited += 16;
      apb_read(RegDrainStatus, value);
      held_seen = value[DrainHeld];
    end
    held_cycle = apb_done_cycle;
    check(held_seen, $sformatf("DRAIN_STATUS 0x%08h: packer not held after %0d clocks with the %s held", value, waited,
                               mode));

    // clear in the chosen member spacing of a run
    waited = 0;
    begin
      longint unsigned seen;
      seen = stop_held_refreshes;
      while ((stop_held_refreshes == seen || (stop_held_refreshes - 1) % run_length != members - 1) &&
             waited < 400 * period) begin
        @(posedge clk);
        waited++;
      end
    end
    repeat ($urandom_range(period - 2)) @(posedge clk);
    refreshes_at_stop = stop_held_refreshes;
    ctrl_value &= ~32'h1;
    apb_write(RegCtrl, ctrl_value);
    stop_cycle = apb_done_cycle;
    stop_held_feeding = 1'b0;
    bundle_queue.delete();
    apb_read(RegDrainStatus, drain_at_stop);
    commands_at_stop = logged_commands;
    $display("[%0t] packer held at clock %0d, stop at clock %0d, refresh %0d of subchannel 0 (member %0d of its run), %s held, release after %0d clocks",
             $time, held_cycle, stop_cycle, refreshes_at_stop, (refreshes_at_stop - 1) % run_length + 1, mode, hold);
    check(drain_at_stop[DrainHeld] || hold < 8,
          $sformatf("DRAIN_STATUS 0x%08h: packer no longer held just after the clear", drain_at_stop));

    // release as software may, while waiting for STATUS.done
    release_cycle = 0;
    done_cycle = 0;
    fork
      begin
        if (hold >= 0) begin
          while (cycle < stop_cycle + longint'(hold)) @(posedge clk);
        end else begin
          while (cycle < stop_cycle + 2000 && !stop_held_done) @(posedge clk);
          check(!stop_held_done, "STATUS.done while the fifo ring was full and unread");
        end
        release_cycle = cycle;
        axi_mem.hold_aw = 1'b0;
        axi_mem.hold_w = 1'b0;
        axi_mem.hold_b = 1'b0;
        if (mode == "fifo") stop_held_read_fifo(read_lines);
      end
      begin
        waited = 0;
        forever begin
          apb_read(RegStatus, value);
          if (value[StatusDone] || waited > 4000) break;
          repeat (2) @(posedge clk);
          waited++;
        end
        done_cycle = apb_done_cycle;
        stop_held_done = 1'b1;
      end
    join
    $display("STATUS 0x%08h at clock %0d, %0d clocks after the clear, hold released at clock %0d", value, done_cycle,
             done_cycle - stop_cycle, release_cycle);
    check(value[StatusDone] && !value[StatusCapturing], $sformatf("STATUS 0x%08h after the clear", value));
    // the staged lines leave the SRAM within 64 clocks of the release, and the stop drain runs 64 clocks after
    check(done_cycle >= stop_cycle + StopDrainClocks && done_cycle <= release_cycle + 2 * StopDrainClocks + 16,
          $sformatf("STATUS.done %0d clocks after the clear and %0d after the release", done_cycle - stop_cycle,
                    done_cycle - release_cycle));
    if (mode != "fifo") axi_wait_idle(20000);
    repeat (QuietClocks) @(posedge clk);
    finish_monitor(1'b0, 1'b1);
    axi_report("held stop");

    // the memory ring, read after the end of capture
    if (mode == "fifo") begin
      axi_decode_finish(1'b0, 1'b1);
      check(read_lines == axi_mem.acked_bytes / 64, $sformatf("%0d lines read, %0d acknowledged", read_lines,
                                                              axi_mem.acked_bytes / 64));
    end else begin
      axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b1);
    end
    axi_check_pointers();
    expect_reg(RegRecords, 32'(pd_dpi_dec_count(axi_dec, CountRecords)), '1, "RECORDS against the memory ring");
    check(pd_dpi_dec_count(axi_dec, CountRuns) > 0, "no refresh-run record in the memory ring");
    $display("held stop: %0d commands at the tap before the traffic stopped at the clear, %0d decoded from memory, %0d lost in gap records, %0d after the trace's last record",
             commands_at_stop, pd_dpi_dec_count(axi_dec, CountCommands), pd_dpi_dec_count(axi_dec, CountGapLost),
             longint'(commands_at_stop) - longint'(pd_dpi_dec_count(axi_dec, CountCommands)) -
               longint'(pd_dpi_dec_count(axi_dec, CountGapLost)));
  endtask

  // A software stop while the drain holds the packer, with a refresh run open on subchannel 0 and subchannel 1
  // filling the trace with four ACTs a clock. The bus stalls (+case=bus) or the fifo ring is full and unread
  // (+case=fifo). Capture must outlast the hold, and once the bus moves again or software reads the ring, every
  // command stamped before the stop is in memory or reported by a gap record.
  task automatic run_axi_stop_wait();
    string which;
    logic [31:0] value;
    longint unsigned read_lines;
    bit fifo;
    int waited;
    int k;
    check(codec_on && NumSubch > 1, "the held-stop test needs +codec and two subchannels");
    if (!$value$plusargs("case=%s", which)) which = "bus";
    check(which == "bus" || which == "fifo", $sformatf("unknown +case=%s", which));
    fifo = which == "fifo";
    axi_bus(0, 0, 0, 2, 40);
    axi_mem.hold_aw = !fifo;
    axi_mem.hold_w = !fifo;
    axi_program(axi_ring_at(11), fifo ? 8 * 1024 : 1024 * 1024, fifo, 0);
    traffic = TrafficIdle;
    axi_begin(32'h0);
    axi_decode_begin(1'b1);
    read_lines = 0;

    // traffic until the packer has been held for 300 clocks
    waited = 0;
    k = 0;
    while (waited < 300) begin
      while (bundle_queue.size() < 8) begin
        bundle_t bundle;
        bundle = '0;
        if (k % 12 == 0) bundle[0][0] = refresh_slot(CmdRefAb, 0, 1, 0);
        for (int p = 0; p < 8; p += 2) begin
          bundle[1][p] = refresh_slot(CmdAct, 0, p / 2 % Cfg.NumBankGroups, k % Cfg.NumBanksPerGroup);
          bundle[1][p].addr = pd_addr_t'($urandom_range(18'h3FFFF));
        end
        bundle_queue.push_back(bundle);
        k++;
      end
      if (dut.packer_hold) waited++;
      @(posedge clk);
      check(k < 200000, "the packer was never held");
      if (k >= 200000) return;
    end
    wait_bundles();
    repeat (4) @(posedge clk);

    // stop while held, and stay held for a while
    ctrl_value &= ~32'h1;
    apb_write(RegCtrl, ctrl_value);
    repeat (1000) @(posedge clk);
    apb_read(RegStatus, value);
    check(value[StatusCapturing] && !value[StatusDone],
          $sformatf("STATUS 0x%08h: capture ended 1,000 clocks after a stop while the packer was held", value));
    check(dut.packer_hold, "the packer is no longer held 1,000 clocks after the stop");

    // release the hold, by the bus or by reading the ring
    axi_mem.hold_aw = 1'b0;
    axi_mem.hold_w = 1'b0;
    waited = 0;
    while (dut.capturing && waited < 40000) begin
      if (fifo && waited % 50 == 0) axi_fifo_read(read_lines);
      @(posedge clk);
      waited++;
    end
    check(!dut.capturing, $sformatf("capture still on %0d clocks after the hold was released", waited));
    $display("capture ended %0d clocks after the hold was released", waited);
    repeat (QuietClocks) @(posedge clk);
    finish_monitor(1'b0, 1'b0);

    // the tail
    if (fifo) begin
      waited = 0;
      forever begin
        axi_fifo_read(read_lines);
        apb_read(RegDrainStatus, value);
        if (!value[DrainBusy] || waited > 200) break;
        repeat (50) @(posedge clk);
        waited++;
      end
      axi_fifo_read(read_lines);
      check(!value[DrainBusy], $sformatf("DRAIN_STATUS 0x%08h: still busy after the stop", value));
      axi_decode_finish(1'b0, 1'b0);
    end else begin
      axi_wait_idle(20000);
      axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
    end
    axi_report(which);
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    apb_read(RegStatus, value);
    check(value[StatusDone] && !value[StatusCapturing], $sformatf("STATUS 0x%08h after the stop", value));
    check(pd_dpi_dec_count(mon_dec, CountGaps) > 0, "the hold produced no gap record");
    check(pd_dpi_dec_count(axi_dec, CountRuns) > 0, "no refresh-run record in memory");
    check(pd_dpi_dec_count(axi_dec, CountGapLost) == pd_dpi_dec_count(mon_dec, CountGapLost),
          "memory and monitor count different losses");
    check(pd_dpi_dec_count(axi_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "memory and monitor decode different numbers of commands");
  endtask
