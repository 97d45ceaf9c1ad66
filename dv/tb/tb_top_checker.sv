module tb_top_checker #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
);

  import pd_pkg::*;
  import pd_tb_pkg::*;
  import pd_host_sched_pkg::*;
  import pd_checker_model_pkg::*;

  localparam int NumSubch = int'(Cfg.NumSubch);
  localparam int LinesPerClock = int'(lines_per_clock(Cfg.NumSubch));
  localparam longint unsigned TsMask = Cfg.TsWidth >= 64 ? 64'hFFFF_FFFF_FFFF_FFFF
                                                         : (64'd1 << Cfg.TsWidth) - 64'd1;
  localparam int QuietClocks = 40;

  typedef pd_slot_t [NumSubch-1:0][PhasesPerClock-1:0] bundle_t;

  typedef struct {
    longint unsigned ck;
    int              subch;
    pd_slot_t        slot;
  } script_entry_t;

  // ports
  logic        clk = 1'b0;
  logic        rst_ni = 1'b0;
  bundle_t     tap;
  logic [63:0] systime;
  logic        systime_load;
  logic        trig_out;
  pd_apb_req_t apb_req;
  pd_apb_rsp_t apb_rsp;
  pd_axi_req_t axi_req;
  pd_axi_rsp_t axi_rsp;
  logic        irq;

  always #5 clk = ~clk;

  pd_top #(
    .Cfg(Cfg)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .tap_i         (tap),
    .systime_i     (systime),
    .systime_load_i(systime_load),
    .trig_i        (1'b0),
    .trig_o        (trig_out),
    .apb_req_i     (apb_req),
    .apb_rsp_o     (apb_rsp),
    .axi_req_o     (axi_req),
    .axi_rsp_i     (axi_rsp),
    .irq_o         (irq)
  );

  assign axi_rsp = '0;

  // bench state
  string          test_name;
  int             errors;
  int             model;
  pd_host_sched   sched;
  bit             traffic_on;
  longint unsigned cycle;
  longint unsigned total_clocks;
  longint unsigned max_clocks;
  longint unsigned offset;
  bit             load_request;
  longint unsigned load_value;
  chandle         decoder;
  bit             monitor_on;
  bit [511:0]     open_line;
  bit             open_pending;
  longint unsigned last_activity;
  pd_viol_t       expected[$];
  pd_viol_t       model_log[$];
  script_entry_t  script[$];
  longint unsigned records_matched;
  longint unsigned model_events;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("[%0d] mismatch: %s", cycle, text);
  endfunction

  function automatic string viol_text(pd_viol_t v);
    return $sformatf({"rule %0d sub %0d rank %0d bg %0d bank %0d cmds %0d/%0d ts %0h/%0h ",
                      "straddle %0d measured %0d programmed %0d"}, v.rule, v.subch, v.rank, v.bg,
                     v.bank, v.first_cmd, v.second_cmd, v.first_ts, v.second_ts, v.straddle,
                     v.measured, v.programmed);
  endfunction

  // the model sees the slots the tap samples, stamped as the specification stamps them
  task automatic model_clock();
    int count;
    longint unsigned base = 8 * cycle;
    pdtm_clock_begin(model);
    if (systime_load) begin
      offset = (systime - base) & TsMask;
      pdtm_load(model, longint'(base), longint'(systime & TsMask));
    end
    for (int s = 0; s < NumSubch; s++) begin
      int lane = 0;
      for (int p = 0; p < PhasesPerClock; p++) begin
        int row_known, row;
        longint unsigned itime = base + longint'(p);
        if (!tap[s][p].valid) continue;
        void'(pdtm_command(model, s, lane, int'(tap[s][p].cmd), int'(tap[s][p].ap),
                           int'(tap[s][p].rank), int'(tap[s][p].bg), int'(tap[s][p].bank),
                           int'(tap[s][p].addr), longint'(itime),
                           longint'((itime + offset) & TsMask), row_known, row));
        lane++;
      end
    end
    for (int s = 0; s < NumSubch; s++) pdtm_released(model, s, longint'(base + 8));
    pdtm_clock_end(model);
    count = pdtm_event_count(model);
    for (int i = 0; i < count; i++) begin
      pd_viol_t e;
      int m_subch, m_lane, m_rule, m_rank, m_group, m_bank, m_first, m_second;
      int m_straddle, m_measured, m_programmed;
      longint m_others, m_fi, m_si, m_fts, m_sts;
      pdtm_event(model, i, m_subch, m_lane, m_rule, m_others, m_rank, m_group, m_bank, m_first,
                 m_second, m_fi, m_si, m_fts, m_sts, m_straddle, m_measured, m_programmed);
      e = '0;
      e.valid = 1'b1;
      e.rule = pd_rule_e'(m_rule);
      e.others = pd_rule_mask_t'(m_others);
      e.subch = pd_subch_t'(m_subch);
      e.rank = pd_rank_t'(m_rank);
      e.bg = pd_bg_t'(m_group);
      e.bank = pd_bank_t'(m_bank);
      e.first_cmd = pd_cmd_e'(m_first);
      e.second_cmd = pd_cmd_e'(m_second);
      e.first_itime = pd_itime_t'(m_fi);
      e.second_itime = pd_itime_t'(m_si);
      e.first_ts = pd_ts_t'(m_fts);
      e.second_ts = pd_ts_t'(m_sts);
      e.straddle = m_straddle[0];
      e.measured = m_measured[SpacingWidth-1:0];
      e.programmed = m_programmed[SpacingWidth-1:0];
      expected.push_back(e);
      model_log.push_back(e);
      model_events++;
    end
  endtask

  // tap, time loads and the model, at the sampling edge
  always @(posedge clk) begin
    pd_slot_t slots[MaxSubch][PhasesPerClock];
    bundle_t next;
    total_clocks <= total_clocks + 1;
    if (rst_ni && model >= 0) begin
      model_clock();
      cycle <= cycle + 1;
    end else begin
      cycle <= 0;
    end
    next = '0;
    if (traffic_on && rst_ni) begin
      sched.next_clock(slots);
      for (int s = 0; s < NumSubch; s++) begin
        for (int p = 0; p < PhasesPerClock; p++) next[s][p] = slots[s][p];
      end
    end

    // scripted commands, sampled at the next edge as clock cycle + 1
    while (rst_ni && script.size() > 0 && script[0].ck < 8 * (cycle + 2)) begin
      script_entry_t entry;
      entry = script.pop_front();
      if (entry.ck < 8 * (cycle + 1)) begin
        fail($sformatf("script entry at CK %0d came too late", entry.ck));
      end else begin
        next[entry.subch][entry.ck % 8] = entry.slot;
      end
    end
    tap <= next;
    systime <= load_value;
    systime_load <= load_request;
    load_request = 1'b0;
    if (total_clocks > max_clocks) begin
      fail($sformatf("cycle watchdog: %0d clocks", total_clocks));
      finish_test();
    end
  end

  // packer lines into the decoder
  always @(posedge clk) begin
    if (rst_ni && monitor_on) begin
      bit closed;
      closed = 1'b0;
      for (int i = 0; i < LinesPerClock; i++) begin
        if (dut.packer_lines[i].valid) begin
          int new_errors;
          new_errors = pd_dpi_dec_line(decoder, dut.packer_lines[i].data);
          if (new_errors != 0) fail($sformatf("decoder: %0d errors in a line", new_errors));
          closed = 1'b1;
          last_activity = total_clocks;
        end
      end
      if (dut.packer_open_line.valid) begin
        open_line = dut.packer_open_line.data;
        open_pending = 1'b1;
        last_activity = total_clocks;
      end else if (closed) begin
        open_pending = 1'b0;
      end
      compare_records();
    end
  end

  // decoded violation records against the model, matched by subchannel, time and rule
  task automatic compare_records();
    int kind, subch;
    longint unsigned index, line, ts, field_a, field_b, field_c;
    while (pd_dpi_dec_pop(decoder, kind, subch, index, line, ts, field_a, field_b, field_c)) begin
      int found = -1;
      int rule = int'(field_a[7:0]);
      if (kind != KindViolation) continue;
      for (int k = 0; k < expected.size() && found < 0; k++) begin
        if (expected[k].subch == subch && longint'(expected[k].second_ts) == longint'(ts) &&
            int'(expected[k].rule) == rule) begin
          found = k;
        end
      end
      if (found < 0) begin
        fail($sformatf("violation record rule %0d sub %0d ts %0h that the model did not give",
                       rule, subch, ts));
      end else begin
        pd_viol_t e = expected[found];
        if (field_a[8] != e.straddle || field_a[23:16] != 8'(e.rank) ||
            field_a[31:24] != 8'(e.bg) || field_a[39:32] != 8'(e.bank) ||
            field_a[47:40] != 8'(e.first_cmd) || field_a[55:48] != 8'(e.second_cmd) ||
            field_b != longint'(e.first_ts) || field_c[31:0] != 32'(e.measured) ||
            field_c[63:32] != 32'(e.programmed)) begin
          fail($sformatf("violation record: straddle %0d rank %0d bg %0d bank %0d cmds %0d/%0d first %0h measured %0d programmed %0d; model %s",
                         field_a[8], field_a[23:16], field_a[31:24], field_a[39:32],
                         field_a[47:40], field_a[55:48], field_b, field_c[31:0],
                         field_c[63:32], viol_text(e)));
        end
        // the merge order puts every earlier event of the subchannel ahead of this one
        for (int k = 0; k < found; k++) begin
          if (expected[k].subch == subch && expected[k].second_itime < e.second_itime) begin
            fail($sformatf("record missing ahead of ts %0h: %s", ts, viol_text(expected[k])));
          end
        end
        expected.delete(found);
        records_matched++;
      end
    end
  endtask

  // APB4 requester; setup and access phases begin between edges
  task automatic apb_transfer(input bit write, input logic [15:0] address,
                              input logic [31:0] wdata, output logic [31:0] rdata);
    int waits = 0;
    @(negedge clk);
    apb_req = '0;
    apb_req.paddr = address;
    apb_req.pwrite = write;
    apb_req.pwdata = wdata;
    apb_req.pstrb = 4'hF;
    apb_req.psel = 1'b1;
    @(negedge clk);
    apb_req.penable = 1'b1;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
      if (++waits > 1000) begin
        fail($sformatf("APB access to 0x%04h got no PREADY", address));
        break;
      end
    end
    rdata = apb_rsp.prdata;
    if (apb_rsp.pslverr) fail($sformatf("APB access to 0x%04h answered with PSLVERR", address));
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] wdata);
    logic [31:0] rdata;
    apb_transfer(1'b1, address, wdata, rdata);
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] rdata);
    apb_transfer(1'b0, address, '0, rdata);
  endtask

  task automatic quiet(int clocks);
    bit was_on = traffic_on;
    traffic_on = 0;
    repeat (clocks) @(posedge clk);
    traffic_on = was_on;
  endtask

  // capture with the checker on, from a quiet tap so the enable meets no command
  task automatic start(pd_timing_t timing);
    logic [31:0] ctrl;
    for (int n = 0; n < NumTimingRegs; n++) begin
      apb_write(RegTiming0 + 16'(4 * n), 32'(timing[n]));
      pdtm_set_timing(model, n, int'(timing[n]));
    end
    quiet(QuietClocks);
    pd_dpi_dec_begin(decoder, 1, 1, offset);
    pd_dpi_dec_reference(decoder, (8 * cycle + offset) & TsMask);
    monitor_on = 1'b1;
    open_pending = 1'b0;
    ctrl = '0;
    ctrl[CtrlCapture] = 1'b1;
    ctrl[CtrlChecker] = 1'b1;
    ctrl[CtrlMode] = 1'b1;
    apb_write(RegCtrl, ctrl);
    pdtm_set_enable(model, 1);
    quiet(QuietClocks);
    traffic_on = 1;
  endtask

  // quiet tap until the packer idles, then the registers against the model
  task automatic finish_capture();
    logic [31:0] value;
    int waited = 0;
    traffic_on = 0;
    repeat (QuietClocks) @(posedge clk);
    while (total_clocks - last_activity < 64 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    apb_write(RegCtrl, 32'h4);
    repeat (QuietClocks + StopDrainClocks) @(posedge clk);
    monitor_on = 1'b0;
    if (open_pending) void'(pd_dpi_dec_tail(decoder, open_line));
    if (pd_dpi_dec_finish(decoder, 0, 0) != 0) fail("decoder errors at the end of the trace");
    compare_records();
    foreach (expected[k]) fail($sformatf("violation never recorded: %s", viol_text(expected[k])));
    if (pd_dpi_dec_errors(decoder) != 0) fail("the decoder found errors in the trace");

    for (int s = 0; s < NumSubch; s++) begin
      apb_read(RegSkidDrops0 + 16'(4 * s), value);
      if (value != 0) fail($sformatf("%0d skid drops on subchannel %0d", value, s));
      apb_read(RegTraceDrops0 + 16'(4 * s), value);
      if (value != 0) fail($sformatf("%0d trace FIFO drops on subchannel %0d", value, s));
    end
    apb_read(RegSideDrops, value);
    if (value != 0) fail($sformatf("%0d side queue drops", value));
    for (int r = 0; r < NumRules; r++) begin
      apb_read(RegViolCount0 + 16'(4 * r), value);
      if (longint'(value) != pdtm_viol_total(model, r)) begin
        fail($sformatf("VIOL_COUNT%0d reads %0d, model %0d", r, value, pdtm_viol_total(model, r)));
      end
    end
    apb_read(RegSkippedChecks, value);
    if (longint'(value) != pdtm_skipped_total(model)) begin
      fail($sformatf("SKIPPED_CHECKS reads %0d, model %0d", value, pdtm_skipped_total(model)));
    end
    for (int r = 0; r < NumRules; r++) begin
      logic [31:0] word[4];
      int margin, subch, rank, group, bank;
      longint ts;
      bit valid = pdtm_min_margin(model, r, margin, subch, rank, group, bank, ts);
      for (int w = 0; w < 4; w++) apb_read(RegMinMargin0 + 16'(16 * r + 4 * w), word[w]);
      if (!valid && word[0] != 32'h7FFF_FFFF) begin
        fail($sformatf("MIN_MARGIN%0d reads %0d with no pair checked", r, $signed(word[0])));
      end else if (valid && ($signed(word[0]) != margin ||
                             word[1][11:0] != {2'(bank), 3'(group), 4'(rank), 3'(subch)} ||
                             {word[3], word[2]} != 64'(ts))) begin
        fail($sformatf("MIN_MARGIN%0d reads %0d at %03h ts %0h, model %0d sub %0d rank %0d bg %0d bank %0d ts %0h",
                       r, $signed(word[0]), word[1][11:0], {word[3], word[2]}, margin, subch, rank,
                       group, bank, ts));
      end
    end
  endtask

  function automatic void put(longint unsigned ck, pd_cmd_e cmd, int rank = 0, int group = 0,
                             int bank = 0, int addr = 0, int subch = 0);
    script_entry_t entry;
    entry.ck = ck;
    entry.subch = subch;
    entry.slot = '0;
    entry.slot.valid = 1'b1;
    entry.slot.cmd = cmd;
    entry.slot.rank = pd_rank_t'(rank);
    entry.slot.bg = pd_bg_t'(group);
    entry.slot.bank = pd_bank_t'(bank);
    entry.slot.addr = pd_addr_t'(addr);
    script.push_back(entry);
  endfunction

  // a legality report of the model against its hand-worked spacing and location
  task automatic want(int index, longint unsigned ck, int subch, pd_rule_e rule, int group,
                      int bank, longint measured);
    if (index >= model_log.size()) begin
      fail($sformatf("the model gave no event %0d (rule %0d at CK %0d)", index, rule, ck));
    end else if (model_log[index].second_itime != ck || model_log[index].subch != subch ||
                 model_log[index].rule != rule || model_log[index].bg != group ||
                 model_log[index].bank != bank || model_log[index].measured != measured ||
                 model_log[index].programmed != 0) begin
      fail($sformatf("model event %0d is %s, the case expects rule %0d at CK %0d bg %0d bank %0d measured %0d",
                     index, viol_text(model_log[index]), rule, ck, group, bank, measured));
    end
  endtask

  // The refresh debt's bounds meet at a rank's first refresh only with both limits at zero,
  // so they stay zero until every rank has refreshed once. The scheduler refreshes again only
  // after a rise, which keeps a second refresh out of that window.
  task automatic join_debt(pd_timing_t timing);
    bit all_started;
    int low = sched.refresh_low;
    int high = sched.refresh_high;
    sched.refresh_low = 1;
    sched.refresh_high = 1;
    do begin
      @(posedge clk);
      all_started = 1;
      for (int s = 0; s < NumSubch; s++) begin
        for (int r = 0; r < int'(Cfg.NumRanks); r++) begin
          if (!sched.debt_started[s][r]) all_started = 0;
        end
      end
    end while (!all_started);
    repeat (16) @(posedge clk);
    for (int s = 0; s < NumSubch; s++) begin
      for (int r = 0; r < int'(Cfg.NumRanks); r++) begin
        longint debt;
        if (!pdtm_debt(model, s, r, debt) || debt != longint'(sched.debt[s][r])) begin
          fail($sformatf("sub %0d rank %0d: the model's debt is not the scheduler's %0d", s, r,
                         sched.debt[s][r]));
        end
      end
    end
    apb_write(RegTiming0 + 16'(4 * T_REF_POSTPONE), 32'(timing[T_REF_POSTPONE]));
    pdtm_set_timing(model, T_REF_POSTPONE, int'(timing[T_REF_POSTPONE]));
    apb_write(RegTiming0 + 16'(4 * T_REF_PULLIN), 32'(timing[T_REF_PULLIN]));
    pdtm_set_timing(model, T_REF_PULLIN, int'(timing[T_REF_PULLIN]));
    sched.refresh_low = low;
    sched.refresh_high = high;
  endtask

  task automatic inject(int rule);
    sched.inject(rule, sched.below(NumSubch));
    while (sched.directed_busy()) @(posedge clk);
    if (!sched.directed_ok) fail($sformatf("rule %0d not injected: %s", rule, sched.directed_message));
    repeat (8) @(posedge clk);
  endtask

  task automatic finish_test();
    $display("violation events: model %0d, records matched %0d", model_events, records_matched);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $error("%s failed", test_name);
    end
    $finish;
  endtask

  initial begin
    longint commands;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_checker_rules";
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 3_000_000;
    if (!$value$plusargs("commands=%d", commands)) commands = 20000;
    seed = $urandom;
    model = -1;
    errors = 0;
    traffic_on = 0;
    monitor_on = 0;
    load_request = 0;
    load_value = 0;
    offset = 0;
    total_clocks = 0;
    apb_req = '0;
    tap = '0;
    decoder = pd_dpi_dec_new(null, NumSubch, int'(Cfg.TsWidth), "checker");
    sched = new(Cfg, team_timing(), seed);
    repeat (10) @(posedge clk);
    #1;
    model = pdtm_new(NumSubch, int'(Cfg.NumRanks), int'(Cfg.NumBankGroups),
                     int'(Cfg.NumBanksPerGroup), int'(Cfg.TsWidth));
    pdtm_set_enable(model, 0);
    rst_ni = 1'b1;
    $display("test %s, seed %0d, %0d subchannels", test_name, seed, NumSubch);

    case (test_name)
      "top_checker_rules": begin
        // every rule broken once in random legal traffic, with a time load in between
        pd_timing_t zero_limits = team_timing();
        zero_limits[T_REF_POSTPONE] = '0;
        zero_limits[T_REF_PULLIN] = '0;
        start(zero_limits);
        join_debt(team_timing());
        for (int rule = 0; rule < NumRules; rule++) begin
          if (rule inside {R_RR_RANK, R_WW_RANK, R_RW_RANK, R_WR_RANK} && Cfg.NumRanks < 2) continue;
          if (rule == R_FAW && Cfg.NumBankGroups < 3) continue;
          repeat (200) @(posedge clk);
          if (rule == R_RCD) begin
            load_value = 64'h0000_1234_0000_0000;
            load_request = 1'b1;
          end
          inject(rule);
        end
        finish_capture();
      end
      "top_checker_legal": begin
        longint unsigned start_count;
        start(team_timing());
        start_count = sched.total_issued;
        while (sched.total_issued - start_count < commands) @(posedge clk);
        finish_capture();
        if (model_events != 0) fail("the model reported legal traffic");
        if (sched.errors != 0) fail({"the scheduler broke rules: ", sched.error_text});
      end
      "top_checker_stale_open": begin
        // the banks of the checker test stale_open, at the top level
        longint unsigned base;
        start(team_timing());
        traffic_on = 0;
        base = 8 * (cycle + 16);
        put(base + 8, CMD_PREAB);
        put(base + 8, CMD_PREAB, 1, 0, 0, 0, 1);
        put(base + 2000, CMD_ACT, 0, 1, 2, 'h2A5A5);
        put(base + 2008, CMD_ACT, 0, 3, 1, 'h1F00F);
        put(base + 2100, CMD_ACT, 1, 5, 3, 'h00123, 1);
        put(base + 2200, CMD_RD, 0, 1, 2, 'h10);
        put(base + 2100 + 65636, CMD_ACT, 1, 5, 3, 'h00456, 1);
        put(base + 77000, CMD_ACT, 0, 1, 2, 'h3C3C3);
        put(base + 77008, CMD_RD, 0, 3, 1, 'h5);
        put(base + 77100, CMD_REFSB, 0, 0, 1);
        put(base + 77300, CMD_PREPB, 0, 3, 1);
        put(base + 77400, CMD_PREAB);
        put(base + 77400, CMD_PREAB, 1, 0, 0, 0, 1);
        script.sort() with (item.ck);
        while (script.size() > 0) @(posedge clk);
        repeat (QuietClocks) @(posedge clk);
        want(0, base + 2100 + 65636, 1, R_ILL_ACT_OPEN, 5, 3, 65636);
        want(1, base + 77000, 0, R_ILL_ACT_OPEN, 1, 2, 75000);
        want(2, base + 77100, 0, R_ILL_REF_OPEN, 3, 1, 75092);
        if (model_log.size() != 3) begin
          fail($sformatf("the model gave %0d events, the case expects 3", model_log.size()));
          foreach (model_log[k]) $display("   model event %s", viol_text(model_log[k]));
        end
        finish_capture();
      end
      default: fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
