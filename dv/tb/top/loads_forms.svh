  // refresh runs and overload among many system-time loads

  int forms_commands;
  int forms_loads;
  int forms_neighbour;

  // offset that the queued loads leave, to within a clock
  longint unsigned forms_offset;

  function automatic planned_load_t forms_load();
    planned_load_t planned;
    longint unsigned base;
    base = 8 * (cycle + 1 + longint'(bundle_queue.size()));
    planned.load = 1'b1;
    // one load in four lands near the running time, so that only the load itself calls for an absolute time
    if ($urandom_range(3) == 0) planned.value = (base + forms_offset + 64'($urandom_range(16))) & TsMask;
    else planned.value = {$urandom, $urandom};
    forms_offset = (planned.value - base) & TsMask;
    forms_loads++;
    return planned;
  endfunction

  function automatic void forms_push(bundle_t bundle, bit load);
    planned_load_t planned;
    planned.load = 1'b0;
    planned.value = '0;
    if (bundle_queue.size() == 0) forms_offset = offset;
    if (load) planned = forms_load();
    for (int s = 0; s < NumSubch; s++) begin
      for (int p = 0; p < 8; p++) forms_commands += bundle[s][p].valid ? 1 : 0;
    end
    bundle_queue.push_back(bundle);
    load_queue.push_back(planned);
  endfunction

  // A RD, WR, ACT or PREpb on subchannel 1 in one clock of four, never a refresh. The count is kept to
  // forms_neighbour during a hold, because its trace FIFO would otherwise fill and drop.
  function automatic bundle_t forms_background();
    bundle_t bundle;
    int cmds [4] = '{CmdRd, CmdWr, CmdAct, CmdPrePb};
    bundle = '0;
    if (NumSubch > 1 && forms_neighbour > 0 && $urandom_range(3) == 0) begin
      bundle[1][$urandom_range(6)] = make_slot(cmds[$urandom_range(3)]);
      forms_neighbour--;
    end
    return bundle;
  endfunction

  // three reads, writes, activates or precharges on every subchannel, to fill the buffer ahead of the hold
  function automatic bundle_t forms_fill();
    bundle_t bundle;
    int cmds [4] = '{CmdRd, CmdWr, CmdAct, CmdPrePb};
    bundle = '0;
    for (int s = 0; s < NumSubch; s++) begin
      for (int p = 0; p < 8; p += 3) bundle[s][p] = make_slot(cmds[$urandom_range(3)]);
    end
    return bundle;
  endfunction

  // a command of any kind on subchannel 0, clear of phase 7 so that no two-CK command crosses the clock
  function automatic bundle_t forms_command();
    bundle_t bundle;
    int cmd;
    bundle = forms_background();
    cmd = ($urandom_range(1) == 0) ? random_one_ck() : random_two_ck();
    bundle[0][$urandom_range(6)] = make_slot(cmd);
    return bundle;
  endfunction

  // Pairs of a command and a load on subchannel 0, then a run of REFab of one rank, then the closing load. With
  // +tight the loads of the pairs lie in consecutive clocks, each command in its load's clock, and the run fills
  // the one clock between the last two loads.
  task automatic forms_sequence(input bit tight, input int pairs, input int members, input int spacing);
    int first;
    int last;
    int rank;
    bundle_t bundle;

    // pairs
    for (int n = 0; n < pairs; n++) begin
      if (tight) begin
        forms_push(forms_command(), 1'b1);
      end else begin
        forms_push(forms_command(), 1'b0);
        repeat ($urandom_range(2)) forms_push(forms_background(), 1'b0);
        forms_push(forms_background(), 1'b1);
        repeat ($urandom_range(2)) forms_push(forms_background(), 1'b0);
      end
    end

    // the run, members at phase first + k * spacing from the start of its first clock
    rank = $urandom_range(Cfg.NumRanks - 1);
    first = tight ? $urandom_range(7 - (members - 1) * spacing) : $urandom_range(7);
    last = first + (members - 1) * spacing;
    if (tight) begin
      bundle = forms_background();
      for (int k = 0; k < members; k++) bundle[0][first + k * spacing] = refresh_slot(CmdRefAb, rank, 0, 0);
      forms_push(bundle, 1'b1);
    end else begin
      for (int c = 0; c <= last / 8; c++) begin
        bundle = forms_background();
        for (int k = 0; k < members; k++) begin
          if ((first + k * spacing) / 8 == c) bundle[0][(first + k * spacing) % 8] = refresh_slot(CmdRefAb, rank, 0, 0);
        end
        forms_push(bundle, 1'b0);
      end
      repeat ($urandom_range(2)) forms_push(forms_background(), 1'b0);
    end
    $display("[%0t] %0d pairs, then %0d REFab of rank %0d %0d CK apart from phase %0d", $time, pairs, members, rank,
             spacing, first);

    // closing load, then a few quiet clocks
    forms_push(forms_background(), 1'b1);
    repeat (4) forms_push('0, 1'b0);
  endtask

  // Case held: the pairs and the run while AWREADY and WREADY are low and the packer is held, in the stop mode
  // of a memory ring. +spacing sets the run's spacing in CK (a random one without it), +tight as above.
  task automatic run_forms_held();
    int spacing;
    int members;
    int pairs;
    int waited;
    bit tight;
    logic [31:0] value;
    longint unsigned commands;
    tight = $test$plusargs("tight");
    members = $urandom_range(3, 2);
    if (!$value$plusargs("spacing=%d", spacing)) spacing = tight ? $urandom_range(7 / (members - 1), 1)
                                                                 : $urandom_range(2000, 1);
    if (tight && (members - 1) * spacing > 7) members = 2;
    check(spacing >= 1 && spacing <= 65535, $sformatf("+spacing=%0d is no legal run spacing", spacing));
    check(!tight || spacing <= 7, $sformatf("+tight needs a spacing below 8 CK, not %0d", spacing));
    check(Cfg.HasAxiDrain, "the forms test needs the AXI drain");
    pairs = $urandom_range(30, 18);
    axi_bus(0, 0, 0, 2, 40);
    axi_program(axi_ring_at(14), 4 * 1024 * 1024, 1'b0, 0);
    traffic = TrafficIdle;
    skid_limit = 0;
    apb_write(RegSideDrops, 32'h0);
    axi_begin(32'h0);
    forms_commands = 0;
    forms_loads = 0;
    held_issued = 0;
    held_in_hold = 0;
    forms_neighbour = 1000000;
    for (int c = 0; c < 200; c++) forms_push(forms_background(), 1'b0);
    wait_bundles();

    // stall the bus until the packer is held
    axi_mem.hold_aw = 1'b1;
    axi_mem.hold_w = 1'b1;
    waited = 0;
    value = '0;
    while (!value[DrainHeld] && waited < 100000) begin
      for (int c = 0; c < 8; c++) forms_push(forms_fill(), 1'b0);
      wait_bundles();
      waited += 8;
      apb_read(RegDrainStatus, value);
    end
    check(value[DrainHeld], $sformatf("DRAIN_STATUS 0x%08h: packer not held %0d clocks into the stall", value,
                                      waited));
    $display("[%0t] packer held at clock %0d, %s pairs", $time, cycle, tight ? "tight" : "spread");

    forms_neighbour = 8;
    forms_sequence(tight, pairs, members, spacing);
    wait_bundles();
    check(held_in_hold == longint'(forms_loads),
          $sformatf("%0d of the %0d loads fell while the packer was held", held_in_hold, forms_loads));

    // release
    axi_mem.hold_aw = 1'b0;
    axi_mem.hold_w = 1'b0;
    forms_neighbour = 1000000;
    for (int c = 0; c < 100; c++) forms_push(forms_background(), 1'b0);
    wait_bundles();

    axi_end();
    axi_report("forms held");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
    held_check_loads(mon_dec, "monitor");
    held_check_loads(axi_dec, "memory");
    check(held_issued == longint'(forms_loads),
          $sformatf("%0d loads applied, %0d planned", held_issued, forms_loads));
    commands = longint'(forms_commands);
    check(pd_dpi_dec_count(mon_dec, CountGapLost) == 0 && pd_dpi_dec_count(axi_dec, CountGapLost) == 0,
          $sformatf("%0d and %0d commands lost in gaps at the packer and in memory",
                    pd_dpi_dec_count(mon_dec, CountGapLost), pd_dpi_dec_count(axi_dec, CountGapLost)));
    check(pd_dpi_dec_count(mon_dec, CountMatched) == commands,
          $sformatf("%0d commands matched at the packer, %0d issued", pd_dpi_dec_count(mon_dec, CountMatched),
                    commands));
    check(pd_dpi_dec_count(axi_dec, CountMatched) == commands,
          $sformatf("%0d commands matched in memory, %0d issued", pd_dpi_dec_count(axi_dec, CountMatched), commands));
    expect_runs(codec_on ? 1 : 0, tight ? "between loads in consecutive clocks" : "closed by a load");
  endtask

  // Case overload: five commands in every clock on subchannel 0 for 300 clocks with a load every +load_every
  // clocks, in the on-chip ring. +per_clock=8 gives one-CK commands in every phase, as top_overload does, so
  // that the skid buffer drops.
  task automatic run_forms_overload();
    int every;
    int per_clock;
    bit carry_in;
    bit carry_out;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    longint unsigned commands;
    if (!$value$plusargs("load_every=%d", every)) every = 2;
    if (!$value$plusargs("per_clock=%d", per_clock)) per_clock = 5;
    check(every >= 1, $sformatf("+load_every=%0d", every));
    check(per_clock >= 1 && per_clock <= 8, $sformatf("+per_clock=%0d", per_clock));
    traffic = TrafficIdle;
    skid_limit = 0;
    shadow_on = 1'b1;
    apb_write(RegSideDrops, 32'h0);
    begin_capture(32'h0);
    forms_commands = 0;
    forms_loads = 0;
    held_issued = 0;

    carry_in = 1'b0;
    for (int c = 0; c < 300; c++) begin
      bundle_t bundle;
      bundle = '0;
      bundle[0] = place(per_clock, per_clock > 5, carry_in, carry_out);
      carry_in = carry_out;
      forms_push(bundle, c % every == every - 1);
      if (bundle_queue.size() > 4) @(posedge clk);
    end
    wait_bundles();
    $display("[%0t] %0d commands, %0d a clock, and %0d loads, one every %0d clocks", $time, forms_commands, per_clock,
             forms_loads, every);

    end_capture();
    check_capture_registers();
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
    held_check_loads(mon_dec, "monitor");
    held_check_loads(buf_dec, "readout");
    check(held_issued == longint'(forms_loads), $sformatf("%0d loads applied, %0d planned", held_issued, forms_loads));
    commands = longint'(forms_commands);
    check(pd_dpi_dec_count(mon_dec, CountMatched) + pd_dpi_dec_count(mon_dec, CountGapLost) == commands,
          $sformatf("%0d commands matched and %0d lost in gaps at the packer, %0d issued",
                    pd_dpi_dec_count(mon_dec, CountMatched), pd_dpi_dec_count(mon_dec, CountGapLost), commands));
    check(pd_dpi_dec_count(buf_dec, CountMatched) + pd_dpi_dec_count(buf_dec, CountGapLost) == commands,
          $sformatf("%0d commands matched and %0d lost in gaps in the readout, %0d issued",
                    pd_dpi_dec_count(buf_dec, CountMatched), pd_dpi_dec_count(buf_dec, CountGapLost), commands));
    $display("overload: %0d of %0d commands lost in skid gaps, %0d gap records", pd_dpi_dec_count(mon_dec, CountGapLost),
             commands, pd_dpi_dec_count(mon_dec, CountGaps));
  endtask
