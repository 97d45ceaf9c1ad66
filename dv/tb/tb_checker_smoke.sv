`timescale 1ns / 1ps

module tb_checker_smoke;

  import pd_pkg::*;

  localparam pd_cfg_t Cfg = PdDefaultCfg;
  localparam int unsigned Subchs    = Cfg.NumSubch;
  localparam int unsigned Latency   = 3;
  localparam longint      TsOffset  = 1000;
  localparam int unsigned Refi      = 17160;
  localparam int unsigned Postpone  = 4;
  localparam int unsigned MaxClocks = 12000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #0.909 clk = ~clk;
  end

  // stimulus
  typedef struct {
    longint   itime;
    pd_cmd_e  cmd;
    int       rank;
    int       bg;
    int       bank;
    int       addr;
    logic     ap;
  } command_t;

  typedef struct {
    pd_rule_e rule;
    int       rank;
    int       bg;
    int       bank;
    pd_cmd_e  first_cmd;
    pd_cmd_e  second_cmd;
    longint   first_itime;
    longint   second_itime;
    int       measured;
    int       programmed;
    bit       lane_event;
    bit       seen;
  } expect_t;

  command_t commands[$];
  expect_t  expected[$];

  function automatic void issue(longint itime, pd_cmd_e cmd, int rank, int bg = 0, int bank = 0,
                                int addr = 0);
    command_t c;
    c.itime = itime;
    c.cmd   = cmd;
    c.rank  = rank;
    c.bg    = bg;
    c.bank  = bank;
    c.addr  = addr;
    c.ap    = 1'b0;
    commands.push_back(c);
  endfunction

  function automatic void expect_viol(pd_rule_e rule, int rank, int bg, int bank,
                                      pd_cmd_e first_cmd, pd_cmd_e second_cmd,
                                      longint first_itime, longint second_itime,
                                      int measured, int programmed, bit lane_event = 1'b1);
    expect_t e;
    e.rule         = rule;
    e.rank         = rank;
    e.bg           = bg;
    e.bank         = bank;
    e.first_cmd    = first_cmd;
    e.second_cmd   = second_cmd;
    e.first_itime  = first_itime;
    e.second_itime = second_itime;
    e.measured     = measured;
    e.programmed   = programmed;
    e.lane_event   = lane_event;
    e.seen         = 1'b0;
    expected.push_back(e);
  endfunction

  // DUT
  pd_timing_t                         timing;
  logic [63:0]                        rule_enable;
  logic [63:0]                        margin_mask;
  logic                               enable;
  pd_lanes_t [Subchs-1:0]             lanes_in;
  pd_drop_t [Subchs-1:0]              drop_in;
  pd_itime_t [Subchs-1:0]             released_in;
  logic                               load_seen;
  pd_ts_t                             stamp_ts;
  pd_lanes_t [Subchs-1:0]             lanes_out;
  pd_drop_t [Subchs-1:0]              drop_out;
  pd_itime_t [Subchs-1:0]             released_out;
  pd_viol_t [Subchs-1:0][NumLanes:0]  viol;
  pd_itime_t [Subchs-1:0]             viol_wm;
  logic [NumRules-1:0][7:0]           viol_inc;
  logic [15:0]                        skipped_inc;
  pd_margin_t [NumRules-1:0]          min_margin;
  logic [NumRules-1:0]                min_clear;
  pd_margin_t                         margin_sample;

  pd_checker #(
    .Cfg(Cfg)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .enable_i       (enable),
    .timing_i       (timing),
    .rule_enable_i  (rule_enable),
    .margin_mask_i  (margin_mask),
    .lanes_i        (lanes_in),
    .drop_i         (drop_in),
    .released_i     (released_in),
    .load_seen_i    (load_seen),
    .load_itime_i   ('0),
    .stamp_ts_i     (stamp_ts),
    .lanes_o        (lanes_out),
    .drop_o         (drop_out),
    .released_o     (released_out),
    .viol_o         (viol),
    .viol_wm_o      (viol_wm),
    .viol_inc_o     (viol_inc),
    .skipped_inc_o  (skipped_inc),
    .min_margin_o   (min_margin),
    .min_clear_i    (min_clear),
    .margin_sample_o(margin_sample)
  );

  // test program
  initial begin
    timing = '0;
    timing[T_RCD]          = 16'd20;
    timing[T_RAS]          = 16'd40;
    timing[T_RP]           = 16'd15;
    timing[T_RC]           = 16'd50;
    timing[T_REFI]         = 16'(Refi);
    timing[T_REF_POSTPONE] = 16'(Postpone);
    timing[T_REF_PULLIN]   = 16'd0;
    timing[T_RAAMMT]       = 16'd1000;
    rule_enable = '1;
    margin_mask = '1;

    // tRCD met at its limit, then missed by one
    issue(100, CMD_PREAB, 0);
    issue(200, CMD_ACT, 0, 1, 2, 'h123);
    issue(220, CMD_RD, 0, 1, 2, 5);
    issue(300, CMD_ACT, 0, 2, 0, 'h456);
    issue(319, CMD_RD, 0, 2, 0, 7);
    expect_viol(R_RCD, 0, 2, 0, CMD_ACT, CMD_RD, 300, 319, 19, 20);

    // ACT to an open bank
    issue(400, CMD_ACT, 0, 3, 1, 'h10);
    issue(500, CMD_ACT, 0, 3, 1, 'h11);
    expect_viol(R_ILL_ACT_OPEN, 0, 3, 1, CMD_ACT, CMD_ACT, 400, 500, 100, 0);

    // PREab one short of tRAS against the newest open bank, then tRP missed
    // by one, then a PREab at exactly tRAS
    issue(600, CMD_ACT, 0, 4, 0, 'h20);
    issue(608, CMD_ACT, 0, 5, 1, 'h21);
    issue(647, CMD_PREAB, 0);
    expect_viol(R_RAS, 0, 5, 1, CMD_ACT, CMD_PREAB, 608, 647, 39, 40);
    issue(661, CMD_ACT, 0, 5, 1, 'h22);
    expect_viol(R_RP, 0, 5, 1, CMD_PREAB, CMD_ACT, 647, 661, 14, 15);
    issue(701, CMD_PREAB, 0);

    // postponement: rank 0 refreshes exactly at its fifth deadline, rank 1 never. With no
    // pull-in allowed the low bound of the debt starts at zero at the first refresh, so rank 1
    // passes the limit at its fifth rise.
    issue(1000, CMD_REFAB, 0);
    issue(1004, CMD_REFAB, 1);
    issue(1000 + 5 * Refi, CMD_REFAB, 0);
    expect_viol(R_REF_POSTPONE, 1, 0, 0, CMD_REFAB, CMD_NONE, 1004, 1004 + 5 * Refi,
                Postpone + 1, Postpone, 1'b0);
  end

  // driver: the commands of tap clock c go out in clock c with released = 8c + 8
  longint lane_clock[longint];
  int     clock_count;
  int     errors;

  task automatic drive();
    int next;
    next = 0;
    for (int c = 0; c < MaxClocks; c++) begin
      int lane;
      @(negedge clk);
      lanes_in    = '0;
      drop_in     = '0;
      lane        = 0;
      // a load at clock 0 sets the offset that the lanes carry
      load_seen   = 1'b1;
      stamp_ts    = pd_ts_t'(8 * c + TsOffset);
      while (next < commands.size() && commands[next].itime < 8 * (c + 1)) begin
        lanes_in[0][lane].valid = 1'b1;
        lanes_in[0][lane].cmd   = commands[next].cmd;
        lanes_in[0][lane].ap    = commands[next].ap;
        lanes_in[0][lane].rank  = pd_rank_t'(commands[next].rank);
        lanes_in[0][lane].bg    = pd_bg_t'(commands[next].bg);
        lanes_in[0][lane].bank  = pd_bank_t'(commands[next].bank);
        lanes_in[0][lane].addr  = pd_addr_t'(commands[next].addr);
        lanes_in[0][lane].itime = pd_itime_t'(commands[next].itime);
        lanes_in[0][lane].ts    = pd_ts_t'(commands[next].itime + TsOffset);
        lane_clock[commands[next].itime] = clock_count;
        lane++;
        next++;
      end
      for (int s = 0; s < Subchs; s++) begin
        released_in[s] = pd_itime_t'(8 * (c + 1));
      end
    end
  endtask

  // monitor
  always @(posedge clk) begin
    if (rst_n) begin
      clock_count <= clock_count + 1;
      for (int s = 0; s < Subchs; s++) begin
        for (int k = 0; k <= NumLanes; k++) begin
          if (viol[s][k].valid) begin
            check_event(s, k, viol[s][k]);
          end
        end
      end
    end
  end

  function automatic void check_event(int s, int k, pd_viol_t v);
    bit found;
    found = 1'b0;
    foreach (expected[i]) begin
      if (!expected[i].seen && v.rule == expected[i].rule &&
          longint'(v.second_itime) == expected[i].second_itime) begin
        expect_t e;
        e = expected[i];
        expected[i].seen = 1'b1;
        found = 1'b1;
        if (s != 0 || int'(v.rank) != e.rank ||
            int'(v.bg) != e.bg || int'(v.bank) != e.bank || v.first_cmd != e.first_cmd ||
            v.second_cmd != e.second_cmd || longint'(v.first_itime) != e.first_itime ||
            int'(v.measured) != e.measured || int'(v.programmed) != e.programmed ||
            v.others != '0 || v.straddle || v.subch != 0 ||
            longint'(v.first_ts) != e.first_itime + TsOffset ||
            longint'(v.second_ts) != e.second_itime + TsOffset) begin
          $error("event %s at %0d: got rank %0d bg %0d bank %0d cmds %s/%s first %0d ts %0d/%0d measured %0d programmed %0d others %h lane %0d",
                 v.rule.name(), e.second_itime, v.rank, v.bg, v.bank, v.first_cmd.name(),
                 v.second_cmd.name(), v.first_itime, v.first_ts, v.second_ts, v.measured,
                 v.programmed, v.others, k);
          errors++;
        end
        if (e.lane_event && clock_count - lane_clock[e.second_itime] != Latency) begin
          $error("event %s at %0d: %0d clocks after its lane, expected %0d", v.rule.name(),
                 e.second_itime, clock_count - lane_clock[e.second_itime], Latency);
          errors++;
        end
      end
    end
    if (!found) begin
      $error("unexpected event %s at %0d (first %0d, measured %0d, programmed %0d)",
             v.rule.name(), v.second_itime, v.first_itime, v.measured, v.programmed);
      errors++;
    end
  endfunction

  // open row on the delayed lanes
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < NumLanes; k++) begin
        if (lanes_out[0][k].valid && lanes_out[0][k].cmd == CMD_RD) begin
          logic [RowWidth-1:0] row;
          row = lanes_out[0][k].itime == 220 ? RowWidth'('h123) : RowWidth'('h456);
          if (!lanes_out[0][k].row_known || lanes_out[0][k].row != row) begin
            $error("RD at %0d: row known %b row %h, expected %h", lanes_out[0][k].itime,
                   lanes_out[0][k].row_known, lanes_out[0][k].row, row);
            errors++;
          end
        end
      end
    end
  end

  function automatic void check_min(pd_rule_e rule, int margin, longint itime, int rank, int bg,
                                    int bank);
    pd_margin_t m;
    m = min_margin[rule];
    if (!m.valid || int'(m.margin) != margin || longint'(m.ts) != itime + TsOffset ||
        int'(m.rank) != rank || int'(m.bg) != bg || int'(m.bank) != bank || m.rule != rule) begin
      $error("minimum margin of %s: valid %b margin %0d ts %0d rank %0d bg %0d bank %0d",
             rule.name(), m.valid, m.margin, m.ts, m.rank, m.bg, m.bank);
      errors++;
    end
  endfunction

  initial begin
    errors      = 0;
    clock_count = 0;
    enable      = 1'b0;
    min_clear   = '0;
    lanes_in    = '0;
    drop_in     = '0;
    released_in = '0;
    load_seen   = 1'b0;
    stamp_ts    = '0;
    rst_n       = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;
    enable = 1'b1;
    drive();
    repeat (10) @(posedge clk);

    foreach (expected[i]) begin
      if (!expected[i].seen) begin
        $error("missing event %s at %0d", expected[i].rule.name(), expected[i].second_itime);
        errors++;
      end
    end
    check_min(R_RCD, -1, 319, 0, 2, 0);
    check_min(R_RAS, -1, 647, 0, 5, 1);
    check_min(R_RP, -1, 661, 0, 5, 1);
    check_min(R_REF_POSTPONE, -1, 1004 + 5 * Refi, 1, 0, 0);
    if (errors == 0) begin
      $display("tb_checker_smoke: PASS, %0d events", expected.size());
    end else begin
      $error("tb_checker_smoke: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
