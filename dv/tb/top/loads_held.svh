  // system-time loads during an AXI hold and in every clock

  localparam int HeldCmds [6] = '{CmdAct, CmdRd, CmdWr, CmdPrePb, CmdRefAb, CmdRefSb};

  bit held_feeding;
  bit held_verbose;
  bit held_carry [NumSubch];
  int held_wait;
  int held_spacing [$];
  longint unsigned held_issued;
  longint unsigned held_in_hold;
  longint unsigned held_first_clock;
  longint unsigned held_last_clock;

  always @(posedge clk) begin
    if (rst_ni && log_on && systime_load) begin
      held_issued++;
      if (dut.packer_hold) held_in_hold++;
      if (held_issued == 1) held_first_clock = cycle;
      held_last_clock = cycle;
      if (held_verbose) begin
        $display("[%0t] load %0d in clock %0d, packer %s", $time, held_issued, cycle,
                 dut.packer_hold ? "held" : "not held");
      end
    end
  end

  // three in ten free slots of each subchannel take a command, the slot after a two-CK command kept free
  function automatic bundle_t held_bundle();
    bundle_t bundle;
    bundle = '0;
    for (int s = 0; s < NumSubch; s++) begin
      int p;
      p = held_carry[s] ? 1 : 0;
      held_carry[s] = 1'b0;
      while (p < 8) begin
        if ($urandom_range(9) < 3) begin
          int cmd;
          cmd = HeldCmds[$urandom_range(5)];
          bundle[s][p] = make_slot(cmd);
          if (two_ck(cmd)) begin
            if (p == 7) held_carry[s] = 1'b1;
            p++;
          end
        end
        p++;
      end
    end
    return bundle;
  endfunction

  // one bundle a clock, and a load wherever the spacing list says
  task automatic held_feed();
    while (held_feeding) begin
      while (bundle_queue.size() < 2) begin
        planned_load_t planned;
        planned.load = 1'b0;
        planned.value = '0;
        if (held_spacing.size() > 0) begin
          if (held_wait <= 0) begin
            planned.load = 1'b1;
            planned.value = {$urandom, $urandom};
            void'(held_spacing.pop_front());
            if (held_spacing.size() > 0) held_wait = held_spacing[0] - 1;
          end else begin
            held_wait--;
          end
        end
        bundle_queue.push_back(held_bundle());
        load_queue.push_back(planned);
      end
      @(posedge clk);
    end
  endtask

  // spacing[0] clocks from now to the first load, then spacing[i] clocks from load i - 1 to load i
  task automatic held_loads(input int spacing [$]);
    held_wait = spacing[0] - 1;
    held_spacing = spacing;
    while (held_spacing.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  function automatic void held_start_feed();
    for (int s = 0; s < NumSubch; s++) held_carry[s] = 1'b0;
    held_spacing.delete();
    held_wait = 0;
    held_issued = 0;
    held_in_hold = 0;
    held_feeding = 1'b1;
    held_verbose = $test$plusargs("held_verbose");
  endfunction

  task automatic held_stop_feed();
    held_feeding = 1'b0;
    wait_bundles();
    load_queue.delete();
    @(posedge clk);
  endtask

  // every load of the capture in its own time-load record
  task automatic held_check_loads(input chandle dec, input string what);
    longint unsigned records;
    records = pd_dpi_dec_count(dec, CountTimeLoads);
    $display("%s: %0d loads, %0d while the packer was held, %0d time-load records, %0d records lost in side gaps",
             what, held_issued, held_in_hold, records, pd_dpi_dec_count(dec, CountSideLost));
    check(records == held_issued, $sformatf("%s: %0d time-load records for %0d loads", what, records, held_issued));
  endtask

  // Pattern a gives loads in 20 to 60 consecutive clocks during the hold, pattern b 20 to 30 loads 20 to 40
  // clocks apart. A few more loads follow the release.
  task automatic run_loads_held();
    string pattern;
    int spacing [$];
    int waited;
    int count;
    logic [31:0] value;
    logic [31:0] hold_clocks;
    longint unsigned held_cycle;
    longint unsigned release_cycle;
    if (!$value$plusargs("pattern=%s", pattern)) pattern = "a";
    check(pattern == "a" || pattern == "b", $sformatf("unknown +pattern=%s", pattern));
    check(Cfg.HasAxiDrain, "the held-load test needs the AXI drain");
    axi_bus(0, 0, 0, 2, 40);
    axi_program(axi_ring_at(13), 4 * 1024 * 1024, 1'b0, 0);
    traffic = TrafficIdle;
    skid_limit = 0;
    apb_write(RegSideDrops, 32'h0);
    axi_begin(32'h0);
    held_start_feed();
    fork
      held_feed();
    join_none
    repeat ($urandom_range(300, 100)) @(posedge clk);

    // stall the bus until the packer is held
    axi_mem.hold_aw = 1'b1;
    axi_mem.hold_w = 1'b1;
    waited = 0;
    value = '0;
    while (!value[DrainHeld] && waited < 100000) begin
      repeat (8) @(posedge clk);
      waited += 8;
      apb_read(RegDrainStatus, value);
    end
    held_cycle = apb_done_cycle;
    check(value[DrainHeld], $sformatf("DRAIN_STATUS 0x%08h: packer not held %0d clocks into the stall", value,
                                      waited));
    repeat ($urandom_range(50, 5)) @(posedge clk);

    // loads during the stall
    if (pattern == "a") begin
      count = $urandom_range(60, 20);
      for (int i = 0; i < count; i++) spacing.push_back(1);
    end else begin
      count = $urandom_range(30, 20);
      for (int i = 0; i < count; i++) spacing.push_back(i == 0 ? 1 : $urandom_range(40, 20));
    end
    $display("[%0t] packer held at clock %0d, %0d loads of pattern %s from clock %0d", $time, held_cycle, count,
             pattern, cycle + 2);
    held_loads(spacing);
    check(held_in_hold == longint'(count),
          $sformatf("%0d of the %0d loads fell while the packer was held", held_in_hold, count));

    // release, and a few loads while the backlog drains
    axi_mem.hold_aw = 1'b0;
    axi_mem.hold_w = 1'b0;
    release_cycle = cycle;
    spacing.delete();
    count = $urandom_range(6, 3);
    for (int i = 0; i < count; i++) spacing.push_back($urandom_range(30, 1));
    held_loads(spacing);
    repeat (200) @(posedge clk);
    held_stop_feed();
    $display("[%0t] bus released at clock %0d, loads from clock %0d to %0d", $time, release_cycle, held_first_clock,
             held_last_clock);

    axi_end();
    axi_report("held loads");
    apb_read(RegHoldClocks, hold_clocks);
    check(hold_clocks > 0, "HOLD_CLOCKS reads zero after the stall");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
    expect_reg(RegSideDrops, 32'(pd_dpi_dec_count(axi_dec, CountSideLost)), '1, "SIDE_DROPS against the side gaps");
    held_check_loads(mon_dec, "monitor");
    held_check_loads(axi_dec, "memory");
    check(pd_dpi_dec_count(axi_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "memory and monitor decode different numbers of commands");
    check(pd_dpi_dec_count(axi_dec, CountGapLost) == pd_dpi_dec_count(mon_dec, CountGapLost),
          "memory and monitor count different losses");
  endtask

  // a load in every clock for 200 clocks while the trace flows, in the on-chip mode
  task automatic run_loads_every_clock();
    int spacing [$];
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    traffic = TrafficIdle;
    skid_limit = 0;
    apb_write(RegSideDrops, 32'h0);
    begin_capture(32'h0);
    held_start_feed();
    fork
      held_feed();
    join_none
    repeat ($urandom_range(300, 100)) @(posedge clk);
    for (int i = 0; i < 200; i++) spacing.push_back(1);
    held_loads(spacing);
    repeat ($urandom_range(300, 100)) @(posedge clk);
    held_stop_feed();
    end_capture();
    check_capture_registers();
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
    expect_reg(RegSideDrops, 32'h0, '1, "SIDE_DROPS");
    held_check_loads(mon_dec, "monitor");
    held_check_loads(buf_dec, "readout");
    check(pd_dpi_dec_count(buf_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "buffer and monitor decode different numbers of commands");
  endtask
