  task automatic run_checker_parse();
    logic [31:0] value;
    longint unsigned counted;
    traffic = TrafficRandom;
    density = 250;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    for (int n = 0; n < NumTimingRegs; n++) begin
      apb_write(RegTiming0 + 16'(4 * n), 32'(4 + n % 9));
    end
    for (int rule = 0; rule < NumRules; rule++) begin
      apb_write(RegViolCount0 + 16'(4 * rule), 32'h0);
    end
    begin_capture(32'h0000_0004);
    repeat (1500) @(posedge clk);
    end_capture();
    counted = 0;
    for (int rule = 0; rule < NumRules; rule++) begin
      apb_read(RegViolCount0 + 16'(4 * rule), value);
      counted += value;
    end
    apb_read(RegSideDrops, value);
    $display("violations: %0d records, %0d counted, %0d side drops", pd_dpi_dec_count(mon_dec, CountViolations),
             counted, value);
    check(value == 32'(pd_dpi_dec_count(mon_dec, CountSideLost)),
          $sformatf("SIDE_DROPS %0d, side-queue gap records count %0d", value, pd_dpi_dec_count(mon_dec, CountSideLost)));
    check(pd_dpi_dec_count(mon_dec, CountViolations) > 20, "random traffic with the checker on gave few violations");
    check(counted >= pd_dpi_dec_count(mon_dec, CountViolations),
          "VIOL_COUNT totals fewer pairs than violation records in the trace");
  endtask

  task automatic program_timing(input pd_timing_t timing);
    for (int n = 0; n < NumTimingRegs; n++) begin
      apb_write(RegTiming0 + 16'(4 * n), 32'(timing[n]));
    end
  endtask

  function automatic void start_legal_traffic();
    sched = new(Cfg, team_timing(), $urandom);
    sched.slack_percent = 0;
    traffic = TrafficLegal;
  endfunction

  // legal traffic at the team's timing values with the checker on
  task automatic run_legal();
    logic [31:0] value;
    longint unsigned counted;
    skid_limit = 0;
    program_timing(team_timing());
    for (int rule = 0; rule < NumRules; rule++) begin
      apb_write(RegViolCount0 + 16'(4 * rule), 32'h0);
    end
    begin_capture(32'h0000_0004);
    start_legal_traffic();
    repeat (6000) @(posedge clk);
    end_capture();
    check_capture_registers();
    counted = 0;
    for (int rule = 0; rule < NumRules; rule++) begin
      apb_read(RegViolCount0 + 16'(4 * rule), value);
      counted += value;
    end
    check(sched.errors == 0, $sformatf("host scheduler broke %0d rules: %s", sched.errors, sched.error_text));
    check(pd_dpi_dec_count(mon_dec, CountViolations) == 0 && counted == 0,
          $sformatf("legal traffic gave %0d violation records, %0d counted", pd_dpi_dec_count(mon_dec, CountViolations),
                    counted));
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "legal traffic produced gaps");
  endtask

  task automatic run_stress();
    longint unsigned target;
    logic [31:0] value;
    string shape;
    if (!$value$plusargs("commands=%d", target)) target = 1000000;
    if (!$value$plusargs("shape=%s", shape)) shape = "legal";
    skid_limit = 0;
    shadow_on = 1'b0;
    begin_capture(32'h0000_0010);
    // legal traffic from the host scheduler, or the five-command pattern the skid buffer is sized for
    if (shape == "peak") begin
      traffic = TrafficFull;
    end else begin
      start_legal_traffic();
    end
    while (logged_commands < target) begin
      repeat (1000) @(posedge clk);
    end
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0,
          $sformatf("%0d gap records with %s traffic", pd_dpi_dec_count(mon_dec, CountGaps), shape));
    check(pd_dpi_dec_count(mon_dec, CountMatched) + pd_dpi_dec_count(mon_dec, CountGapLost) >= target,
          $sformatf("%0d commands checked and %0d counted lost, target %0d", pd_dpi_dec_count(mon_dec, CountMatched),
                    pd_dpi_dec_count(mon_dec, CountGapLost), target));
    $display("stress: %0d commands decoded, %0d lost in gap records, %0d clocks, %0d lines, %0d laps of the buffer",
             pd_dpi_dec_count(mon_dec, CountMatched), pd_dpi_dec_count(mon_dec, CountGapLost), cycle, monitor_lines,
             monitor_lines / BufferLines);
    codec_stress_check();
  endtask
