  // pairs of the block-end tests
  localparam int BlockPairsPerRound = 64;
  localparam int BlockRcd = 60;
  localparam int BlockRdColumn = 'h10;
  localparam int BlockActRow = 'h100;
  // records written this many clocks or more after their block's sync are counted together
  localparam int BlockNearClocks = 4;
  // RECORDS reads of each pair, in clocks after the RD's tap clock
  localparam int BlockFirstRead = ViolationLatencyLimit + 1;
  localparam int BlockSecondRead = ViolationLatencyLimit + 4;

  typedef struct {
    int subch;
    int bg;
    int bank;
    int act_clock;
    int rd_clock;
  } block_pair_t;

  // reads a register with its first access clock at the given clock, which must lie ahead
  task automatic latency_read_at(input longint unsigned access_clock, input logic [15:0] address,
                                 output logic [31:0] value);
    @(negedge clk);
    check(cycle < access_clock, $sformatf("read planned for clock %0d, already at clock %0d", access_clock, cycle));
    while (cycle + 1 < access_clock) @(negedge clk);
    apb_read(address, value);
    check(apb_done_cycle == access_clock + 1,
          $sformatf("read planned with its first access clock at %0d completed at clock %0d", access_clock,
                    apb_done_cycle));
  endtask

  // Rank 1 command of the filler on an even phase. Reads and writes come in streams to one bank at a column
  // step of 8, which the codec writes as NEXT records, so that 1,280 pairs fit the default buffer.
  function automatic pd_slot_t latency_block_filler(inout int stream_cmd, inout int stream_bg,
                                                    inout int stream_column);
    pd_slot_t slot;
    if ($urandom_range(9) == 0) begin
      slot = latency_filler_slot(CmdMrw, 0);
      slot.addr = pd_addr_t'($urandom_range(16'hFFFF));
      return slot;
    end
    if ($urandom_range(15) == 0) begin
      stream_cmd = ($urandom_range(1) == 0) ? CmdRd : CmdWr;
      stream_bg = $urandom_range(int'(Cfg.NumBankGroups) - 1);
    end
    stream_column = (stream_column + 8) % 2048;
    slot = latency_filler_slot(stream_cmd, stream_bg);
    slot.addr = pd_addr_t'(stream_column);
    return slot;
  endfunction

  // ACT and RD pairs that break tRCD, every 6 to 8 clocks on subchannels 0 and 1 in turn, with a PREab of rank 0
  // on both after every 64 pairs. RECORDS is read with its first access clock 17 and 20 clocks after each RD's
  // tap clock. The trace runs over several blocks, so block ends fall on and just ahead of violation records.
  // +block_traffic: 1,280 pairs, with reads, writes and MRWs of rank 1 in most even phases of both subchannels.
  // +block_pairs=N: N pairs instead. A raw trace of that traffic fills the buffer after about 470 pairs.
  task automatic run_viol_latency_block();
    block_pair_t pairs [$];
    bundle_t plan [$];
    int pre_clocks [$];
    expected_viol_t expected [$];
    longint unsigned read_clock [$];
    logic [31:0] read_value [$];
    int sampled_at [longint unsigned];
    longint unsigned written_at [longint unsigned];
    int block_first [longint unsigned];
    bit traffic;
    int pair_count;
    int clock;
    int worst;
    int late;
    int opened;
    int near [BlockNearClocks + 1];
    int near_late [BlockNearClocks + 1];
    int worst_near [BlockNearClocks + 1];
    int first_late;
    int blocks;
    bit all_found;
    string mode;
    string late_list;
    logic [31:0] value;
    longint unsigned first_clock;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    traffic = $test$plusargs("block_traffic");
    check(NumSubch > 1 && Cfg.HasChecker, "the block-end test needs two subchannels and the checker");
    if (traffic) check(Cfg.NumRanks > 1, "+block_traffic needs two ranks");
    pair_count = traffic ? 1280 : 384;
    void'($value$plusargs("block_pairs=%d", pair_count));
    mode = ", codec off";
    if (codec_on) mode = ", codec on";
    if (traffic) mode = {mode, ", rank 1 busy in most even phases of both subchannels"};

    // pair plan, in clocks from the first queued bundle
    clock = 4;
    for (int k = 0; k < pair_count; k++) begin
      block_pair_t pair;
      int slot_index;
      slot_index = (k % BlockPairsPerRound) / 2;
      pair.subch = k % 2;
      pair.bg = slot_index % int'(Cfg.NumBankGroups);
      pair.bank = (slot_index / int'(Cfg.NumBankGroups)) % int'(Cfg.NumBanksPerGroup);
      pair.act_clock = clock;
      pair.rd_clock = clock + 2;
      pairs.push_back(pair);
      if (k % BlockPairsPerRound == BlockPairsPerRound - 1 && k + 1 < pair_count) pre_clocks.push_back(clock + 5);
      clock += $urandom_range(8, 6);
    end
    check(2 * int'(Cfg.NumBankGroups * Cfg.NumBanksPerGroup) >= BlockPairsPerRound,
          "fewer banks of rank 0 than pairs in a round");

    for (int c = 0; c < clock + 4; c++) plan.push_back('0);
    foreach (pairs[k]) begin
      pd_slot_t slot;
      slot = '0;
      slot.valid = 1'b1;
      slot.bg = pd_bg_t'(pairs[k].bg);
      slot.bank = pd_bank_t'(pairs[k].bank);
      slot.cmd = pd_cmd_e'(CmdAct);
      slot.addr = pd_addr_t'(BlockActRow);
      plan[pairs[k].act_clock][pairs[k].subch][0] = slot;
      slot.cmd = pd_cmd_e'(CmdRd);
      slot.addr = pd_addr_t'(BlockRdColumn);
      plan[pairs[k].rd_clock][pairs[k].subch][0] = slot;
    end
    foreach (pre_clocks[n]) begin
      for (int s = 0; s < 2; s++) plan[pre_clocks[n]][s][0] = refresh_slot(CmdPreAb, 0, 0, 0);
    end
    // Two-CK commands on even phases only, so a subchannel takes at most four commands a clock and none waits in
    // the skid buffer past its own clock.
    if (traffic) begin
      int stream_cmd [2];
      int stream_bg [2];
      int stream_column [2];
      stream_cmd = '{CmdRd, CmdRd};
      stream_bg = '{0, 0};
      stream_column = '{0, 0};
      foreach (plan[c]) begin
        for (int s = 0; s < 2; s++) begin
          for (int p = 0; p < 8; p += 2) begin
            if (!plan[c][s][p].valid && $urandom_range(3) != 0) begin
              plan[c][s][p] = latency_block_filler(stream_cmd[s], stream_bg[s], stream_column[s]);
            end
          end
        end
      end
    end

    latency_timing_clear();
    apb_write(RegTiming0 + 16'(4 * TimingRcd), 32'(BlockRcd));
    apb_write(RegTiming0 + 16'(4 * TimingRaaMmt), 32'hFFFF);
    latency_begin();
    begin_capture(32'h1 << CtrlChecker);
    latency_on = 1'b1;
    quiet(64);

    // rank 1 banks of the filler, opened long before their first access
    if (traffic) begin
      for (int c = 0; c < (int'(Cfg.NumBankGroups) + 3) / 4; c++) begin
        bundle_t bundle;
        bundle = '0;
        for (int s = 0; s < 2; s++) begin
          for (int n = 0; n < 4 && 4 * c + n < int'(Cfg.NumBankGroups); n++) begin
            bundle[s][2 * n] = latency_filler_slot(CmdAct, 4 * c + n);
            bundle[s][2 * n].addr = pd_addr_t'(18'h00200 + 4 * c + n);
          end
        end
        bundle_queue.push_back(bundle);
      end
      wait_bundles();
      repeat (40) @(posedge clk);
    end

    // queued between edges, so entry c is in the tap at clock first_clock + c
    @(negedge clk);
    first_clock = cycle + 1;
    foreach (plan[c]) bundle_queue.push_back(plan[c]);
    foreach (pairs[k]) begin
      read_clock.push_back(first_clock + longint'(pairs[k].rd_clock + BlockFirstRead));
      read_clock.push_back(first_clock + longint'(pairs[k].rd_clock + BlockSecondRead));
    end
    foreach (read_clock[n]) begin
      latency_read_at(read_clock[n], RegRecords, value);
      read_value.push_back(value);
    end
    wait_bundles();
    repeat (80) @(posedge clk);
    latency_on = 1'b0;
    apb_read(RegStatus, value);
    check(value[StatusCapturing], $sformatf("STATUS 0x%08h: capture ended before the last pair, the buffer is full",
                                            value));

    // every pair's commands at their planned clocks
    foreach (latency_sampled[i]) begin
      if (latency_sampled[i].rank == 0 && latency_sampled[i].cmd inside {CmdAct, CmdRd}) begin
        sampled_at[(((longint'(latency_sampled[i].cycle) * 2 + latency_sampled[i].subch) * 32 + latency_sampled[i].cmd) *
                    8 + latency_sampled[i].bg) * 4 + latency_sampled[i].bank] = i;
      end
    end
    foreach (pairs[k]) begin
      expected_viol_t viol;
      longint unsigned key [2];
      int found [2];
      int cmd [2];
      int at [2];
      cmd = '{CmdAct, CmdRd};
      at = '{pairs[k].act_clock, pairs[k].rd_clock};
      for (int n = 0; n < 2; n++) begin
        key[n] = (((longint'(first_clock + longint'(at[n])) * 2 + pairs[k].subch) * 32 + cmd[n]) * 8 + pairs[k].bg) * 4 +
                 pairs[k].bank;
        found[n] = sampled_at.exists(key[n]) ? sampled_at[key[n]] : -1;
      end
      check(found[0] >= 0 && found[1] >= 0, $sformatf("pair %0d: the ACT or the RD was not sampled at its clock", k));
      viol.subch = pairs[k].subch;
      viol.rule = RuleRcd;
      viol.rank = 0;
      viol.bg = pairs[k].bg;
      viol.bank = pairs[k].bank;
      viol.first_cmd = CmdAct;
      viol.second_cmd = CmdRd;
      viol.first_ts = (found[0] >= 0) ? latency_sampled[found[0]].ts : 0;
      viol.second_ts = (found[1] >= 0) ? latency_sampled[found[1]].ts : 0;
      viol.second_cycle = first_clock + longint'(pairs[k].rd_clock);
      viol.programmed = BlockRcd;
      viol.straddle = 1'b0;
      expected.push_back(viol);
    end

    // records as written, by subchannel and later timestamp
    foreach (latency_written[index]) begin
      written_at[latency_written[index].second_ts * 8 + longint'(latency_written[index].subch)] = index;
    end
    worst = 0;
    late = 0;
    opened = 0;
    foreach (near[n]) begin
      near[n] = 0;
      near_late[n] = 0;
      worst_near[n] = 0;
    end
    first_late = -1;
    all_found = 1'b1;
    late_list = "";
    foreach (expected[e]) begin
      written_viol_t got;
      longint unsigned key;
      int latency;
      int after_sync;
      int bucket;
      bit counted;
      key = expected[e].second_ts * 8 + longint'(expected[e].subch);
      if (!written_at.exists(key)) begin
        check(1'b0, $sformatf("pair %0d: no record of rule %0d on subch %0d for the RD at 0x%0h reached the buffer", e,
                              RuleRcd, expected[e].subch, expected[e].second_ts));
        all_found = 1'b0;
        continue;
      end
      got = latency_written[written_at[key]];
      latency = int'(got.cycle - expected[e].second_cycle);
      after_sync = int'(got.cycle - got.sync_cycle);
      bucket = (after_sync < BlockNearClocks) ? after_sync : BlockNearClocks;
      counted = read_value[2 * e] >= 32'(got.index + 1);

      // contents
      check(got.rule == RuleRcd && got.fields[8] == 1'b0 && int'(got.fields[23:16]) == 0 &&
              int'(got.fields[31:24]) == expected[e].bg && int'(got.fields[39:32]) == expected[e].bank &&
              int'(got.fields[47:40]) == CmdAct && int'(got.fields[55:48]) == CmdRd &&
              got.first_ts == expected[e].first_ts,
            $sformatf("pair %0d: rule %0d rank %0d bg %0d bank %0d commands %0d, %0d straddle %0d first_ts 0x%0h, expected rule %0d rank 0 bg %0d bank %0d commands %0d, %0d straddle 0 first_ts 0x%0h",
                      e, got.rule, got.fields[23:16], got.fields[31:24], got.fields[39:32], got.fields[47:40],
                      got.fields[55:48], got.fields[8], got.first_ts, RuleRcd, expected[e].bg, expected[e].bank, CmdAct,
                      CmdRd, expected[e].first_ts));
      check(got.spacing[31:0] == 32'((expected[e].second_ts - expected[e].first_ts) & TsMask) &&
              int'(got.spacing[63:32]) == BlockRcd && got.spacing[31:0] == 32'd16,
            $sformatf("pair %0d: measured %0d programmed %0d, expected 16 and %0d", e, got.spacing[31:0],
                      got.spacing[63:32], BlockRcd));

      // latency, by the line write and by RECORDS
      $display("pair %0d: subch %0d bg %0d bank %0d, RD sampled at clock %0d, record %0d written at clock %0d, %0d clocks, block %0d record %0d line %0d, %0d clocks after the block's sync, RECORDS %0d at clock +%0d and %0d at +%0d",
               e, expected[e].subch, expected[e].bg, expected[e].bank, expected[e].second_cycle, got.index, got.cycle,
               latency, got.seq, got.position, got.line % LinesPerBlock, after_sync, read_value[2 * e], BlockFirstRead,
               read_value[2 * e + 1], BlockSecondRead);
      check(read_value[2 * e + 1] >= 32'(got.index + 1),
            $sformatf("pair %0d: RECORDS reads %0d at clock +%0d, the record is number %0d", e, read_value[2 * e + 1],
                      BlockSecondRead, got.index + 1));
      check(counted == (latency <= ViolationLatencyLimit),
            $sformatf("pair %0d: the line write gives %0d clocks, but RECORDS reads %0d at clock +%0d for record number %0d",
                      e, latency, read_value[2 * e], BlockFirstRead, got.index + 1));
      if (latency > ViolationLatencyLimit || !counted) begin
        late++;
        if (late > 1) late_list = {late_list, ", "};
        late_list = {late_list, $sformatf("%0d", e)};
        near_late[bucket]++;
        if (first_late < 0) begin
          first_late = e;
          $display("first late pair: %0d", e);
        end
        check(1'b0, $sformatf("pair %0d: violation latency %0d clocks, above %0d (subch %0d, record %0d of block %0d, line %0d of the block, %0d clocks after the block's sync, RECORDS %0d at clock +%0d for record number %0d)",
                              e, latency, ViolationLatencyLimit, expected[e].subch, got.position, got.seq,
                              got.line % LinesPerBlock, after_sync, read_value[2 * e], BlockFirstRead, got.index + 1));
      end
      if (got.position == 0) opened++;
      near[bucket]++;
      if (latency > worst_near[bucket]) worst_near[bucket] = latency;
      if (latency > worst) worst = latency;
    end
    check(latency_written.size() == expected.size(),
          $sformatf("%0d violation records written, %0d expected", latency_written.size(), expected.size()));

    // the first pair of every block after the first, and the case must have been met
    foreach (expected[e]) begin
      longint unsigned key;
      key = expected[e].second_ts * 8 + longint'(expected[e].subch);
      if (written_at.exists(key)) begin
        written_viol_t got;
        got = latency_written[written_at[key]];
        if (got.seq > 0 && !block_first.exists(got.seq)) block_first[got.seq] = e;
      end
    end
    foreach (block_first[seq]) begin
      written_viol_t got;
      int e;
      e = block_first[seq];
      got = latency_written[written_at[expected[e].second_ts * 8 + longint'(expected[e].subch)]];
      $display("block %0d: its first violation record is pair %0d's, record %0d of the block, %0d clocks after its sync, %0d clocks",
               seq, e, got.position, got.cycle - got.sync_cycle, got.cycle - expected[e].second_cycle);
    end
    blocks = int'(latency_block) + 1;
    $display("block ends: %0d blocks, %0d violation records opened a block, of %0d pairs", blocks, opened,
             expected.size());
    for (int n = 0; n <= BlockNearClocks; n++) begin
      string distance;
      distance = $sformatf("%0d clocks", n);
      if (n == BlockNearClocks) distance = {distance, " or more"};
      $display("block ends: %0d records written %s after their block's sync, %0d of them late, largest latency %0d clocks",
               near[n], distance, near_late[n], worst_near[n]);
    end
    if (late > 0) $display("late pairs: %0d: %s", late, late_list);
    else $display("late pairs: 0");
    check(opened > 0, "no violation record opened a block, so no block end fell on a pair");
    if (all_found) begin
      $display("violation latency: %0d clocks from the sampling edge to the line write, the largest of %0d pairs%s",
               worst, expected.size(), mode);
    end

    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountViolations) == longint'(pair_count),
          $sformatf("%0d violation records decoded, expected %0d", pd_dpi_dec_count(mon_dec, CountViolations),
                    pair_count));
    for (int r = 0; r < NumRules; r++) begin
      expect_reg(RegViolCount0 + 16'(4 * r), (r == RuleRcd) ? 32'(pair_count) : 32'h0, '1,
                 $sformatf("VIOL_COUNT%0d", r));
    end
    // the readout takes three clocks a word, so only the short trace is read back
    if (!traffic) begin
      read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
      check(pd_dpi_dec_count(buf_dec, CountViolations) == longint'(pair_count),
            $sformatf("%0d violation records read back over APB, expected %0d",
                      pd_dpi_dec_count(buf_dec, CountViolations), pair_count));
    end
  endtask
