  // codec and store-qualify tests

  import "DPI-C" function void pd_dpi_dec_codec(input chandle dec, input int codec);
  import "DPI-C" function void pd_dpi_dec_keep(input chandle dec, input int keep);
  import "DPI-C" function void pd_dpi_dec_free(input chandle dec);

  localparam logic [15:0] RegFilterBase = 16'h2000;
  localparam logic [15:0] RegFiltered0 = 16'h2400;
  localparam logic [15:0] RegCodecCmds0 = 16'h2420;
  localparam logic [15:0] RegCodecBytes0 = 16'h2440;
  localparam logic [31:0] CtrlCodec = 32'h2;
  localparam int CountCodedBytes0 = 36;
  localparam int CountCodedCmds0 = 44;
  localparam int CountCodedRecords = 52;
  localparam int CountRuns = 53;
  localparam int CountRowsUnavailable = 54;
  localparam int NumBanks = 512;
  localparam int RawCmd = 0;
  localparam int RawAp = 5;
  localparam int RawSubch = 6;
  localparam int RawRank = 9;
  localparam int RawBg = 13;
  localparam int RawBank = 16;
  localparam int RawRow = 18;
  localparam int RawCol = 36;
  localparam int RawTs = 47;
  localparam int RawRowValid = 95;

  typedef struct {
    bit enable;
    bit exclude;
    bit [95:0] mask;
    bit [95:0] match;
  } qual_filter_t;

  typedef struct {
    longint unsigned key;
    longint unsigned ts;
    longint unsigned row;
  } coded_cmd_t;

  bit codec_on;
  bit qual_on;
  qual_filter_t qual_filter [NumSubch][4];
  longint unsigned qual_filtered [NumSubch];
  longint unsigned qual_written [NumSubch];
  // tracker as the specification defines open state: 0 unknown, 1 open, 2 closed
  bit [1:0] qual_state [NumSubch][NumBanks];
  bit [17:0] qual_row [NumSubch][NumBanks];
  bit [18:0] qual_expect_row [longint unsigned];
  // the generator's own view of the same banks
  bit [1:0] gen_state [NumSubch][NumBanks];
  bit [17:0] gen_row [NumSubch][NumBanks];
  bit [10:0] gen_column [NumSubch];
  int gen_bank [NumSubch];
  int qual_density;
  int qual_act_share;

  function automatic logic [31:0] codec_bits();
    return codec_on ? CtrlCodec : 32'h0;
  endfunction

  function automatic int bank_index(int rank, int bg, int bank);
    return rank | (bg << 4) | (bank << 7);
  endfunction

  function automatic bit [95:0] raw_record(int subch, pd_slot_t slot, longint unsigned ts, bit [17:0] row,
                                           bit rowvalid);
    bit [95:0] raw;
    raw = '0;
    raw[RawCmd+:5] = 5'(slot.cmd);
    raw[RawAp] = slot.ap;
    raw[RawSubch+:3] = 3'(subch);
    raw[RawRank+:4] = 4'(slot.rank);
    raw[RawBg+:3] = 3'(slot.bg);
    raw[RawBank+:2] = 2'(slot.bank);
    if (int'(slot.cmd) == CmdRd || int'(slot.cmd) == CmdWr) begin
      raw[RawRow+:18] = rowvalid ? row : 18'h0;
      raw[RawCol+:11] = 11'(slot.addr);
      raw[RawRowValid] = rowvalid;
    end else begin
      raw[RawRow+:18] = 18'(slot.addr);
    end
    raw[RawTs+:48] = 48'(ts);
    return raw;
  endfunction

  function automatic bit filter_pass(int subch, bit [95:0] raw);
    bit any_include;
    bit included;
    any_include = 1'b0;
    included = 1'b0;
    for (int f = 0; f < 4; f++) begin
      if (qual_filter[subch][f].enable) begin
        bit hit;
        hit = ((raw ^ qual_filter[subch][f].match) & qual_filter[subch][f].mask) == '0;
        if (qual_filter[subch][f].exclude) begin
          if (hit) return 1'b0;
        end else begin
          any_include = 1'b1;
          if (hit) included = 1'b1;
        end
      end
    end
    return !any_include || included;
  endfunction

  // every tap command passes here in sampling order; returns 1 when the command is filtered
  function automatic bit qual_note(int subch, pd_slot_t slot, longint unsigned ts);
    int cmd;
    int index;
    bit rowvalid;
    bit [17:0] row;
    bit filtered;
    if (!qual_on) return 1'b0;
    cmd = int'(slot.cmd);
    index = bank_index(int'(slot.rank), int'(slot.bg), int'(slot.bank));
    rowvalid = qual_state[subch][index] == 2'd1;
    row = rowvalid ? qual_row[subch][index] : 18'h0;
    filtered = !filter_pass(subch, raw_record(subch, slot, ts, row, rowvalid));
    if (log_on) begin
      if (filtered) begin
        qual_filtered[subch]++;
      end else begin
        qual_written[subch]++;
        if (cmd == CmdRd || cmd == CmdWr) qual_expect_row[{ts[60:0], 3'(subch)}] = {rowvalid, row};
      end
    end
    case (cmd)
      CmdAct: begin
        qual_state[subch][index] = 2'd1;
        qual_row[subch][index] = 18'(slot.addr);
      end
      CmdRd, CmdWr: if (slot.ap) qual_state[subch][index] = 2'd2;
      CmdPrePb: qual_state[subch][index] = 2'd2;
      CmdPreSb: begin
        for (int g = 0; g < 8; g++) qual_state[subch][bank_index(int'(slot.rank), g, int'(slot.bank))] = 2'd2;
      end
      CmdPreAb: begin
        for (int g = 0; g < 8; g++) begin
          for (int b = 0; b < 4; b++) qual_state[subch][bank_index(int'(slot.rank), g, b)] = 2'd2;
        end
      end
      default: ;
    endcase
    return filtered;
  endfunction

  task automatic qual_write_filter(input int subch, input int f, input qual_filter_t filter);
    logic [15:0] base;
    base = RegFilterBase + 16'(16'h80 * subch + 16'h20 * f);
    qual_filter[subch][f] = filter;
    apb_write(base, {30'h0, filter.exclude, filter.enable});
    for (int w = 0; w < 3; w++) begin
      apb_write(base + 16'(4 + 4 * w), filter.mask[32*w+:32]);
      apb_write(base + 16'(16 + 4 * w), filter.match[32*w+:32]);
    end
  endtask

  task automatic qual_clear_filters();
    qual_filter_t off;
    off = '{default: '0};
    for (int s = 0; s < NumSubch; s++) begin
      for (int f = 0; f < 4; f++) qual_write_filter(s, f, off);
    end
  endtask

  task automatic codec_clear_counters();
    for (int s = 0; s < NumSubch; s++) begin
      apb_write(RegFiltered0 + 16'(4 * s), 32'h0);
      apb_write(RegCodecCmds0 + 16'(4 * s), 32'h0);
      apb_write(RegCodecBytes0 + 16'(4 * s), 32'h0);
      qual_filtered[s] = 0;
      qual_written[s] = 0;
    end
  endtask

  // CTRL.codec is set on its own before capture starts
  task automatic codec_enable(input logic [31:0] ctrl);
    if (codec_on) apb_write(RegCtrl, ctrl | CtrlCodec);
    if ($test$plusargs("codec") && !Cfg.HasCodec) begin
      apb_write(RegCtrl, ctrl | CtrlCodec);
      expect_reg(RegCtrl, 32'h0, CtrlCodec, "CTRL.codec in a build without the codec");
    end
  endtask

  // FILTERED and the codec counters after a software stop
  task automatic codec_check_registers();
    for (int s = 0; s < NumSubch; s++) begin
      if (qual_on) begin
        expect_reg(RegFiltered0 + 16'(4 * s), 32'(qual_filtered[s]), '1, $sformatf("FILTERED%0d", s));
      end
      if (codec_on) begin
        expect_reg(RegCodecCmds0 + 16'(4 * s), 32'(pd_dpi_dec_count(mon_dec, CountCodedCmds0 + s)), '1,
                   $sformatf("CODEC_CMDS%0d against the decoded records", s));
        expect_reg(RegCodecBytes0 + 16'(4 * s), 32'(pd_dpi_dec_count(mon_dec, CountCodedBytes0 + s)), '1,
                   $sformatf("CODEC_BYTES%0d against the decoded records", s));
      end
    end
    if (codec_on) begin
      $display("codec: %0d coded records, %0d refresh runs, %0d rows not available to the monitor",
               pd_dpi_dec_count(mon_dec, CountCodedRecords), pd_dpi_dec_count(mon_dec, CountRuns),
               pd_dpi_dec_count(mon_dec, CountRowsUnavailable));
    end
  endtask

  // rows of the decoded column commands against the tracker model
  task automatic qual_check_rows(input chandle dec);
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    longint unsigned compared;
    int bad;
    compared = 0;
    bad = 0;
    while (pd_dpi_dec_pop(dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      longint unsigned key;
      if (kind != 'h100) continue;
      key = {ts[60:0], 3'(subch)};
      if (!qual_expect_row.exists(key)) continue;
      compared++;
      if (field_b[33] || field_b[32] != qual_expect_row[key][18] || field_b[17:0] != qual_expect_row[key][17:0])
      begin
        if (bad < 10) begin
          check(1'b0, $sformatf("subch %0d ts 0x%0h: row 0x%05h rowvalid %0d%s, tracker gives 0x%05h rowvalid %0d",
                                subch, ts, field_b[17:0], field_b[32], field_b[33] ? " (not available)" : "",
                                qual_expect_row[key][17:0], qual_expect_row[key][18]));
        end
        bad++;
      end
    end
    check(bad == 0, $sformatf("%0d column commands decode with the wrong row", bad));
    check(compared > 0, "no column command was compared");
    $display("qualifier: rows of %0d column commands compared, %0d wrong", compared, bad);
  endtask

  // one command per subchannel and clock at most, in phases 0 to 6, so no two-CK command crosses a clock
  function automatic bundle_t qual_bundle();
    bundle_t bundle;
    bundle = '0;
    for (int s = 0; s < NumSubch; s++) begin
      pd_slot_t slot;
      int pick;
      int index;
      int phase;
      if ($urandom_range(999) >= qual_density) continue;
      slot = '0;
      slot.valid = 1'b1;
      slot.rank = pd_rank_t'($urandom_range(Cfg.NumRanks - 1));
      slot.bg = pd_bg_t'($urandom_range(Cfg.NumBankGroups - 1));
      slot.bank = pd_bank_t'($urandom_range(Cfg.NumBanksPerGroup - 1));
      index = bank_index(int'(slot.rank), int'(slot.bg), int'(slot.bank));
      pick = $urandom_range(99);
      if (pick < qual_act_share) begin
        slot.cmd = pd_cmd_e'(CmdAct);
        slot.addr = pd_addr_t'($urandom_range(18'h3FFFF));
        gen_state[s][index] = 2'd1;
        gen_row[s][index] = 18'(slot.addr);
      end else if (pick < 75) begin
        // a column command to an open bank, or to one never opened since reset
        if (gen_state[s][index] == 2'd2) begin
          slot.cmd = pd_cmd_e'(CmdAct);
          slot.addr = pd_addr_t'($urandom_range(18'h3FFFF));
          gen_state[s][index] = 2'd1;
          gen_row[s][index] = 18'(slot.addr);
        end else begin
          slot.cmd = pd_cmd_e'($urandom_range(1) ? CmdRd : CmdWr);
          slot.addr = pd_addr_t'($urandom_range(11'h7FF));
          slot.ap = ($urandom_range(9) == 0);
          if (slot.ap) gen_state[s][index] = 2'd2;
        end
      end else if (pick < 85) begin
        slot.cmd = pd_cmd_e'(CmdPrePb);
        gen_state[s][index] = 2'd2;
      end else if (pick < 95) begin
        slot.cmd = pd_cmd_e'($urandom_range(1) ? CmdMrw : CmdMrr);
        slot.addr = pd_addr_t'($urandom_range(18'h3FFFF));
      end else begin
        slot.cmd = pd_cmd_e'($urandom_range(1) ? CmdRefAb : CmdPdx);
      end
      phase = $urandom_range(6);
      bundle[s][phase] = slot;
    end
    return bundle;
  endfunction

  task automatic qual_traffic(input int clocks);
    repeat (clocks) begin
      bundle_queue.push_back(qual_bundle());
      @(posedge clk);
    end
    while (bundle_queue.size() > 0) @(posedge clk);
    repeat (QuietClocks) @(posedge clk);
  endtask

  task automatic qual_begin();
    qual_on = 1'b1;
    qual_density = 400;
    qual_act_share = 30;
    qual_expect_row.delete();
    pd_dpi_dec_keep(mon_dec, 1);
    qual_clear_filters();
    begin_capture(32'h0);
  endtask

  task automatic qual_end();
    traffic = TrafficIdle;
    end_capture();
    check_capture_registers();
    qual_check_rows(mon_dec);
    for (int s = 0; s < NumSubch; s++) begin
      $display("qualifier: subch %0d: %0d commands written, %0d filtered", s, qual_written[s], qual_filtered[s]);
    end
  endtask

  // a filter that masks one raw field, matching a value the traffic carries often
  function automatic qual_filter_t field_filter(int field, bit exclude);
    qual_filter_t filter;
    filter = '{default: '0};
    filter.enable = 1'b1;
    filter.exclude = exclude;
    case (field)
      0: begin
        filter.mask[RawCmd+:5] = 5'h1F;
        filter.match[RawCmd+:5] = 5'($urandom_range(1) ? CmdRd : CmdAct);
      end
      1: begin
        filter.mask[RawAp] = 1'b1;
        filter.match[RawAp] = 1'($urandom_range(1));
      end
      2: begin
        filter.mask[RawSubch+:3] = 3'h7;
        filter.match[RawSubch+:3] = 3'($urandom_range(NumSubch - 1));
      end
      3: begin
        filter.mask[RawRank+:4] = 4'hF;
        filter.match[RawRank+:4] = 4'($urandom_range(Cfg.NumRanks - 1));
      end
      4: begin
        filter.mask[RawBg+:3] = 3'h7;
        filter.match[RawBg+:3] = 3'($urandom_range(Cfg.NumBankGroups - 1));
      end
      5: begin
        filter.mask[RawBank+:2] = 2'h3;
        filter.match[RawBank+:2] = 2'($urandom_range(Cfg.NumBanksPerGroup - 1));
      end
      6: begin
        // low row bits, and the top bit that is zero for rows under 2^17
        filter.mask[RawRow+:18] = 18'h20003;
        filter.match[RawRow+:18] = 18'($urandom_range(3));
      end
      7: begin
        filter.mask[RawCol+:11] = 11'h403;
        filter.match[RawCol+:11] = 11'($urandom_range(3)) | ($urandom_range(1) ? 11'h400 : 11'h0);
      end
      8: begin
        filter.mask[RawTs+:48] = 48'h18;
        filter.match[RawTs+:48] = 48'($urandom_range(3) << 3);
      end
      default: begin
        filter.mask[RawRowValid] = 1'b1;
        filter.match[RawRowValid] = 1'($urandom_range(1));
      end
    endcase
    return filter;
  endfunction

  // include and exclude filters on every raw field, each phase with fresh filters written during capture
  task automatic run_qual_fields();
    qual_filter_t filter;
    logic [31:0] value;
    bit slverr;
    // register access: readback, reserved bits, the hole and subchannels outside the build
    for (int s = 0; s < 8; s++) begin
      logic [15:0] base;
      base = RegFilterBase + 16'(16'h80 * s);
      apb_transfer(1'b1, base + 16'h1C, 32'hFFFF_FFFF, value, slverr);
      check(slverr, $sformatf("write to 0x%04h, which holds no register, gave no PSLVERR", base + 16'h1C));
      if (s >= NumSubch) begin
        apb_transfer(1'b1, base + 16'h04, 32'hFFFF_FFFF, value, slverr);
        apb_transfer(1'b0, base + 16'h04, 32'h0, value, slverr);
        check(!slverr && value == 32'h0, $sformatf("FILTER_MASK0 of subch %0d outside the build reads 0x%08h", s,
                                                   value));
        continue;
      end
      apb_write(base, 32'hFFFF_FFFF);
      expect_reg(base, 32'h3, '1, $sformatf("FILTER_CTRL of subch %0d filter 0 with every bit written", s));
      for (int w = 1; w < 7; w++) begin
        logic [31:0] pattern;
        pattern = $urandom();
        apb_write(base + 16'(4 * w), pattern);
        expect_reg(base + 16'(4 * w), pattern, '1, $sformatf("filter word %0d of subch %0d", w, s));
      end
    end
    qual_begin();
    for (int phase = 0; phase < 14; phase++) begin
      traffic = TrafficIdle;
      repeat (QuietClocks) @(posedge clk);
      qual_clear_filters();
      for (int s = 0; s < NumSubch; s++) begin
        if (phase < 10) begin
          // phase n: an include or exclude filter on field n, and another filter on a random field
          qual_write_filter(s, $urandom_range(3), field_filter(phase, 1'((phase + s) % 2)));
        end else if (phase == 10) begin
          // two include filters pass their union
          qual_write_filter(s, 0, field_filter(0, 1'b0));
          qual_write_filter(s, 2, field_filter(3, 1'b0));
        end else if (phase == 11) begin
          // include and exclude together, with a disabled filter that would remove everything
          filter = '{default: '0};
          filter.exclude = 1'b1;
          qual_write_filter(s, 3, filter);
          qual_write_filter(s, 0, field_filter(5, 1'b0));
          qual_write_filter(s, 1, field_filter(7, 1'b1));
        end else begin
          for (int f = 0; f < 4; f++) begin
            qual_filter_t other;
            filter = field_filter($urandom_range(9), 1'($urandom_range(1)));
            other = field_filter($urandom_range(9), 1'b0);
            filter.enable = $urandom_range(1);
            filter.mask |= other.mask;
            filter.match = {$urandom(), $urandom(), $urandom()};
            qual_write_filter(s, f, filter);
          end
        end
      end
      repeat (QuietClocks) @(posedge clk);
      qual_traffic(300);
    end
    qual_end();
    for (int s = 0; s < NumSubch; s++) begin
      check(qual_filtered[s] > 100 && qual_written[s] > 100,
            $sformatf("subch %0d: %0d filtered and %0d written, too few of either", s, qual_filtered[s],
                      qual_written[s]));
    end
  endtask

  // ACTs removed while column commands to their banks still go to the trace
  task automatic run_qual_act();
    qual_filter_t filter;
    qual_begin();
    qual_act_share = 20;
    qual_traffic(300);
    filter = '{default: '0};
    filter.enable = 1'b1;
    filter.exclude = 1'b1;
    filter.mask[RawCmd+:5] = 5'h1F;
    filter.match[RawCmd+:5] = 5'(CmdAct);
    for (int s = 0; s < NumSubch; s++) qual_write_filter(s, 1, filter);
    repeat (QuietClocks) @(posedge clk);
    qual_traffic(800);
    qual_clear_filters();
    repeat (QuietClocks) @(posedge clk);
    qual_traffic(300);
    qual_end();
  endtask

  // every command of the last subchannel filtered, and an include filter that passes everything on the others
  task automatic run_qual_subch();
    qual_filter_t filter;
    int last;
    last = NumSubch - 1;
    qual_begin();
    filter = '{default: '0};
    filter.enable = 1'b1;
    filter.exclude = 1'b1;
    qual_write_filter(last, 2, filter);
    filter.exclude = 1'b0;
    for (int s = 0; s < last; s++) qual_write_filter(s, 0, filter);
    repeat (QuietClocks) @(posedge clk);
    qual_traffic(1500);
    qual_end();
    check(qual_written[last] == 0 && qual_filtered[last] > 200,
          $sformatf("subch %0d: %0d written and %0d filtered with everything excluded", last, qual_written[last],
                    qual_filtered[last]));
    for (int s = 0; s < last; s++) begin
      check(qual_filtered[s] == 0, $sformatf("subch %0d: %0d filtered by an include filter with mask zero", s,
                                             qual_filtered[s]));
    end
    if (codec_on) begin
      expect_reg(RegCodecCmds0 + 16'(4 * last), 32'h0, '1, "CODEC_CMDS of the filtered subchannel");
    end
  endtask

  // coded records are small enough that even the five-command peak loses nothing
  task automatic codec_stress_check();
    longint unsigned lines;
    longint unsigned commands;
    if (!codec_on) return;
    lines = monitor_lines + (open_line_used() ? 1 : 0);
    commands = pd_dpi_dec_count(mon_dec, CountCommands);
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0,
          $sformatf("%0d gap records (%0d commands lost) with the codec on", pd_dpi_dec_count(mon_dec, CountGaps),
                    pd_dpi_dec_count(mon_dec, CountGapLost)));
    $display("stress with the codec: %0d commands in %0d bytes, ratio %.2f:1", commands, 64 * lines,
             real'(12 * commands) / real'(64 * lines));
  endtask

  // refresh runs across clocks

  function automatic pd_slot_t refresh_slot(int cmd, int rank, int bg, int bank);
    pd_slot_t slot;
    slot = '0;
    slot.valid = 1'b1;
    slot.cmd = pd_cmd_e'(cmd);
    slot.rank = pd_rank_t'(rank);
    slot.bg = pd_bg_t'(bg);
    slot.bank = pd_bank_t'(bank);
    return slot;
  endfunction

  task automatic idle_clocks(input int clocks);
    for (int c = 0; c < clocks; c++) bundle_queue.push_back('0);
  endtask

  // count refreshes of subchannel subch at phase 0, one every period clocks,
  // stepping the rank, the bank or neither
  task automatic refresh_stream(input int subch, input int count, input int period, input int step);
    for (int k = 0; k < count; k++) begin
      bundle_t bundle;
      bundle = '0;
      bundle[subch][0] = refresh_slot(step == 1 ? CmdRefSb : CmdRefAb, step == 0 ? k % Cfg.NumRanks : 0, 1,
                                      step == 1 ? k % Cfg.NumBanksPerGroup : 0);
      bundle_queue.push_back(bundle);
      idle_clocks(period - 1);
    end
  endtask

  task automatic one_command(input int subch, input int cmd);
    bundle_t bundle;
    bundle = '0;
    bundle[subch][3] = refresh_slot(cmd, 0, 2, 1);
    if (cmd == CmdAct) bundle[subch][3].addr = pd_addr_t'($urandom_range(18'h3FFFF));
    bundle_queue.push_back(bundle);
  endtask

  task automatic wait_bundles();
    while (bundle_queue.size() > 0) @(posedge clk);
  endtask

  task automatic expect_runs(input longint unsigned runs, input string what);
    $display("runs %s: %0d refresh-run records, %0d expected", what, pd_dpi_dec_count(mon_dec, CountRuns), runs);
    check(pd_dpi_dec_count(mon_dec, CountRuns) == runs,
          $sformatf("%s: %0d refresh-run records, the rule gives %0d", what, pd_dpi_dec_count(mon_dec, CountRuns),
                    runs));
  endtask

  task automatic run_codec_runs();
    string which;
    longint unsigned runs;
    check(codec_on, "the refresh-run test needs +codec and a build with the codec");
    if (!$value$plusargs("case=%s", which)) which = "clocks";
    runs = 0;
    case (which)
      "clocks": begin
        // 40 refreshes 320 CK apart on subchannel 0 while subchannel 1 reads in every clock: two runs of 17
        // and one of 6, and the reads are written while a run is open
        longint unsigned decoded_before;
        begin_capture(32'h0);
        for (int k = 0; k < 40; k++) begin
          bundle_t bundle;
          for (int c = 0; c < 40; c++) begin
            bundle = '0;
            if (c == 0) bundle[0][0] = refresh_slot(CmdRefAb, 0, 0, 0);
            if (NumSubch > 1) bundle[1][4] = refresh_slot(c % 8 == 0 ? CmdAct : CmdRd, 0, 2, 1);
            if (NumSubch > 1 && c % 8 == 0) bundle[1][4].addr = pd_addr_t'(k);
            if (NumSubch > 1 && c % 8 != 0) bundle[1][4].addr = pd_addr_t'(8 * c);
            bundle_queue.push_back(bundle);
          end
          if (k == 8) begin
            wait_bundles();
            decoded_before = pd_dpi_dec_count(mon_dec, CountCommands);
          end
          if (k == 14 && NumSubch > 1) begin
            wait_bundles();
            check(pd_dpi_dec_count(mon_dec, CountCommands) >= decoded_before + 4 * 40 - 64,
                  $sformatf("%0d commands decoded over 240 clocks with a run open, at least %0d expected",
                            pd_dpi_dec_count(mon_dec, CountCommands) - decoded_before, 4 * 40 - 64));
          end
        end
        wait_bundles();
        runs = 3;
      end
      "causes": begin
        begin_capture(32'h0);
        // another command of the subchannel
        refresh_stream(0, 5, 13, 2);
        one_command(0, CmdAct);
        idle_clocks(20);
        runs++;
        // the run-length limit, then the rest as a second run
        refresh_stream(0, 20, 6, 2);
        one_command(0, CmdAct);
        idle_clocks(20);
        runs += 2;
        // its due time, with nothing after it
        refresh_stream(0, 4, 8, 2);
        idle_clocks(40);
        runs++;
        // a change of spacing, then of step, each closes the run and opens another
        refresh_stream(0, 3, 8, 2);
        refresh_stream(0, 3, 10, 2);
        refresh_stream(0, 3, 10, 0);
        one_command(0, CmdAct);
        idle_clocks(40);
        runs += (Cfg.NumRanks > 2) ? 3 : 2;
        // a lone refresh is written when it is due, 65,535 CK later
        refresh_stream(0, 1, 1, 2);
        idle_clocks(RunDueClocks);
        // a time load, 30 clocks after the run's last member and before its due time
        refresh_stream(0, 3, 30, 2);
        refresh_stream(0, 1, 1, 2);
        wait_bundles();
        system_time_load(offset + 64'd123456, 1'b0);
        refresh_stream(0, 4, 9, 2);
        idle_clocks(40);
        runs += 2;
        wait_bundles();
      end
      "two": begin
        // open runs on two subchannels at once, at different spacings and steps
        begin_capture(32'h0);
        for (int c = 0; c < 17 * 3 * 12; c++) begin
          bundle_t bundle;
          bundle = '0;
          if (c % 12 == 0) bundle[0][2] = refresh_slot(CmdRefAb, 0, 0, 0);
          if (NumSubch > 1 && c % 5 == 0) begin
            bundle[1][6] = refresh_slot(CmdRefSb, 0, 3, (c / 5) % Cfg.NumBanksPerGroup);
          end
          bundle_queue.push_back(bundle);
        end
        wait_bundles();
        runs = 3;
        if (NumSubch > 1) runs += (17 * 3 * 12 / 5 + 1 + Cfg.NumBanksPerGroup - 1) / Cfg.NumBanksPerGroup;
      end
      "end": begin
        // a run is open on subchannel 0 when software stops capture, far from its due time, and an ACT of
        // subchannel 1 stamped after its members is already in the trace: the run is closed at the stop and
        // every command is written
        bundle_t last;
        begin_capture(32'h0);
        refresh_stream(0, 6, 8, 2);
        one_command(0, CmdAct);
        idle_clocks(40);
        refresh_stream(0, 4, 1000, 2);
        last = '0;
        last[0][0] = refresh_slot(CmdRefAb, 0, 1, 0);
        bundle_queue.push_back(last);
        if (NumSubch > 1) one_command(1, CmdAct);
        wait_bundles();
        repeat (8) @(posedge clk);
        stop_capture();
        repeat (QuietClocks) @(posedge clk);
        finish_monitor(1'b0, 1'b0);
        check(pd_dpi_dec_count(mon_dec, CountCommands) == 12 + (NumSubch > 1 ? 1 : 0),
              $sformatf("%0d commands decoded after a stop with a run open, %0d expected",
                        pd_dpi_dec_count(mon_dec, CountCommands), 12 + (NumSubch > 1 ? 1 : 0)));
        check_capture_registers();
        expect_runs(2, which);
        return;
      end
      "end_full", "end_freeze": begin
        end_of_capture_runs(which == "end_freeze");
        return;
      end
      default: check(0, $sformatf("unknown +case=%s", which));
    endcase
    end_capture();
    check_capture_registers();
    expect_runs(runs, which);
  endtask

  // ratio of raw bytes to every byte written to the buffer
  // Capture ends in hardware with a run open. Subchannel 0 refreshes every 12
  // clocks at one spacing, so it always holds an open run, while subchannel 1
  // fills the trace with four ACTs a clock, stamped after the run's members.
  task automatic end_of_capture_runs(input bit freeze);
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    longint unsigned depth;
    longint unsigned trigger_cycle;
    logic [31:0] value;
    bit ending_seen;
    int waited;
    int k;
    check(NumSubch > 1, "the end-of-capture run tests need two subchannels");
    if (!$value$plusargs("depth=%d", depth)) depth = 0;
    apb_write(RegPretrigDepth, 32'(depth));
    apb_write(RegIrqEnable, 32'h0000_0002);
    traffic = TrafficIdle;
    begin_capture(freeze ? 32'h0000_0010 : 32'h0);
    ending_seen = 1'b0;
    trigger_cycle = 0;
    waited = 0;
    k = 0;
    while (!irq && waited < 400000) begin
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
      if (freeze && trigger_cycle == 0 && monitor_lines >= longint'(BufferLines) + 300) begin
        apb_write(RegSwTrigger, 32'h1);
        trigger_cycle = apb_done_cycle;
        pd_dpi_sb_trigger(sb, 8 * trigger_cycle, (8 * trigger_cycle + offset) & TsMask, 0);
      end
      if (dut.ending && dut.capturing) ending_seen = 1'b1;
      @(posedge clk);
      waited++;
    end
    check(irq, "capture did not end in hardware");
    check(ending_seen, "capture ended without the ending signal");
    repeat (200) @(posedge clk);
    bundle_queue.delete();
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);
    check(pd_dpi_dec_count(mon_dec, CountRuns) > 0, "no refresh-run record before the end of capture");
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "the end-of-capture traffic produced gaps");
    apb_read(RegStatus, value);
    check(value[StatusDone] && !value[StatusCapturing] && value[StatusFrozen] == freeze,
          $sformatf("STATUS 0x%08h after capture ended in hardware", value));
    read_buffer(freeze, 1'b1, !freeze, lines, first_seq, first_count);
    if (freeze) begin
      check(pd_dpi_dec_count(buf_dec, CountTriggers) == 1, "the frozen buffer lacks the trigger record");
    end else begin
      check(lines == BufferLines, $sformatf("stop mode kept %0d lines, the buffer has %0d", lines, BufferLines));
    end
    apb_write(RegIrqStatus, 32'hFFFF_FFFF);
    apb_write(RegPretrigDepth, 32'h0);
  endtask

  task automatic compression_traffic(input string pattern, input int commands);
    longint unsigned issued;
    int next_clock [NumSubch];
    int step [NumSubch];
    int reads [NumSubch];
    int clock;
    issued = 0;
    clock = 0;
    for (int s = 0; s < NumSubch; s++) begin
      next_clock[s] = 0;
      step[s] = 0;
      reads[s] = 0;
      gen_column[s] = '0;
    end
    while (issued < longint'(commands)) begin
      bundle_t bundle;
      bundle = '0;
      for (int s = 0; s < NumSubch; s++) begin
        pd_slot_t slot;
        int phase;
        if (clock < next_clock[s]) continue;
        slot = '0;
        slot.valid = 1'b1;
        phase = (pattern == "seq") ? 2 * s : $urandom_range(6);
        if (pattern == "seq") begin
          // a row of 16 reads at tCCD, then PREpb and the next row of the same bank
          slot.rank = '0;
          slot.bg = pd_bg_t'(s % Cfg.NumBankGroups);
          case (step[s])
            0: begin
              slot.cmd = pd_cmd_e'(CmdAct);
              gen_row[s][0] = gen_row[s][0] + 18'd1;
              slot.addr = pd_addr_t'(gen_row[s][0]);
              gen_column[s] = '0;
              step[s] = 1;
              next_clock[s] = clock + 3;
            end
            1: begin
              slot.cmd = pd_cmd_e'(CmdRd);
              slot.addr = pd_addr_t'(gen_column[s]);
              gen_column[s] = gen_column[s] + 11'd8;
              reads[s]++;
              next_clock[s] = clock + 1;
              if (reads[s] == 16) begin
                reads[s] = 0;
                step[s] = 2;
                next_clock[s] = clock + 4;
              end
            end
            default: begin
              slot.cmd = pd_cmd_e'(CmdPrePb);
              step[s] = 0;
              next_clock[s] = clock + 3;
            end
          endcase
        end else begin
          // uniform random rank, bank group, bank, row and column: PREpb, ACT, RD or WR
          slot.rank = pd_rank_t'($urandom_range(Cfg.NumRanks - 1));
          slot.bg = pd_bg_t'($urandom_range(Cfg.NumBankGroups - 1));
          slot.bank = pd_bank_t'($urandom_range(Cfg.NumBanksPerGroup - 1));
          case (step[s])
            0: begin
              slot.cmd = pd_cmd_e'(CmdPrePb);
              gen_bank[s] = bank_index(int'(slot.rank), int'(slot.bg), int'(slot.bank));
              step[s] = 1;
            end
            1: begin
              slot.cmd = pd_cmd_e'(CmdAct);
              slot.addr = pd_addr_t'($urandom_range(18'h3FFFF));
              step[s] = 2;
            end
            default: begin
              slot.cmd = pd_cmd_e'($urandom_range(1) ? CmdRd : CmdWr);
              slot.addr = pd_addr_t'($urandom_range(11'h7FF));
              step[s] = 0;
            end
          endcase
          if (step[s] != 1) begin
            slot.rank = pd_rank_t'(gen_bank[s] & 'hF);
            slot.bg = pd_bg_t'((gen_bank[s] >> 4) & 'h7);
            slot.bank = pd_bank_t'((gen_bank[s] >> 7) & 'h3);
          end
          next_clock[s] = clock + $urandom_range(4, 2);
        end
        bundle[s][phase] = slot;
        issued++;
      end
      bundle_queue.push_back(bundle);
      @(posedge clk);
      clock++;
    end
    while (bundle_queue.size() > 0) @(posedge clk);
  endtask

  // An idle channel: REFab to each of ranks ranks at the programmed tREFI, staggered evenly, and nothing
  // else. The ratio over the whole buffer is bounded by the open line and the first block's sync record in
  // a short run, so the ratio over the coded bytes (CODEC_BYTES) is given too.
  task automatic refresh_compression(input int ranks, input int refreshes);
    localparam int Refi = 17160;
    longint unsigned lines;
    longint unsigned commands;
    longint unsigned coded;
    logic [31:0] value;
    int stagger;
    apb_write(RegTiming0 + 16'(4 * T_REFI), 32'(Refi));
    begin_capture(32'h0);
    stagger = Refi / ranks;
    for (int k = 0; k < refreshes; k++) begin
      bundle_t bundle;
      longint unsigned at;
      longint unsigned next;
      at = longint'(k) * stagger;
      next = longint'(k + 1) * stagger;
      bundle = '0;
      for (int s = 0; s < NumSubch; s++) bundle[s][at % 8] = refresh_slot(CmdRefAb, k % ranks, 0, 0);
      bundle_queue.push_back(bundle);
      idle_clocks(int'(next / 8 - at / 8) - 1);
    end
    wait_bundles();
    end_capture();
    check_capture_registers();
    lines = monitor_lines + (open_line_used() ? 1 : 0);
    commands = pd_dpi_dec_count(mon_dec, CountCommands);
    coded = 0;
    for (int s = 0; s < NumSubch; s++) begin
      apb_read(RegCodecBytes0 + 16'(4 * s), value);
      coded += value;
    end
    check(commands == longint'(refreshes) * NumSubch,
          $sformatf("%0d refreshes decoded, %0d issued", commands, refreshes * NumSubch));
    $display("compression refresh: %0d rank(s) at tREFI %0d CK, %0d commands, %0d raw bytes, %0d coded bytes (%.2f:1), %0d bytes written in %0d lines (%.2f:1), %0d refresh-run records",
             ranks, Refi, commands, 12 * commands, coded, real'(12 * commands) / real'(coded), 64 * lines, lines,
             real'(12 * commands) / real'(64 * lines), pd_dpi_dec_count(mon_dec, CountRuns));
  endtask

  task automatic run_compression();
    string pattern;
    real target;
    real ratio;
    longint unsigned lines;
    longint unsigned commands;
    if (!$value$plusargs("pattern=%s", pattern)) pattern = "seq";
    check(codec_on, "the compression test needs +codec and a build with the codec");
    if (pattern == "refresh") begin
      int ranks;
      if (!$value$plusargs("ranks=%d", ranks)) ranks = 1;
      refresh_compression(ranks, 17 * 4);
      expect_runs(ranks == 1 ? 4 * NumSubch : longint'(17 * 4 / 2) * NumSubch, "idle refresh stream");
      return;
    end
    target = (pattern == "seq") ? 3.0 : 1.8;
    begin_capture(32'h0);
    compression_traffic(pattern, 40000 / Shorten);
    end_capture();
    check_capture_registers();
    lines = monitor_lines + (open_line_used() ? 1 : 0);
    commands = pd_dpi_dec_count(mon_dec, CountCommands);
    ratio = real'(12 * commands) / real'(64 * lines);
    $display("compression %s: %0d commands, %0d raw bytes, %0d bytes written in %0d lines, ratio %.2f:1, target %.1f:1",
             pattern, commands, 12 * commands, 64 * lines, lines, ratio, target);
    check(ratio >= target, $sformatf("compression %.2f:1 below the target %.1f:1", ratio, target));
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "gap records in the compression run");
  endtask

  // a decoder started at each block of a wrapped buffer, against the decoder that read every line
  task automatic run_codec_blocks();
    longint unsigned first_seq;
    longint unsigned total_lines;
    longint unsigned total_records;
    longint unsigned last_block;
    longint unsigned unavailable;
    coded_cmd_t full [$];
    chandle block_dec;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    bit runs;
    longint unsigned straddling;
    longint unsigned block_of_last;
    longint unsigned latest_ts;
    longint unsigned block_latest_ts;
    pd_dpi_dec_keep(mon_dec, 1);
    runs = $test$plusargs("runs");
    if (runs) begin
      // subchannel 0 refreshes every 7 clocks and the others read in four phases of every clock, so that
      // refresh runs open across block boundaries
      begin_capture(32'h0000_0010);
      for (int c = 0; monitor_lines < longint'(BufferLines) * 3 / 2 + 37; c++) begin
        bundle_t bundle;
        bundle = '0;
        if (c % 7 == 0) bundle[0][1] = refresh_slot(CmdRefAb, 0, 0, 0);
        for (int s = 1; s < NumSubch; s++) begin
          for (int p = 0; p < 8; p += 2) bundle[s][p] = make_slot(CmdRd);
        end
        bundle_queue.push_back(bundle);
        @(posedge clk);
      end
      wait_bundles();
    end else begin
      traffic = TrafficFull;
      full_count = 4;
      skid_limit = SkidSafeLimit;
      begin_capture(32'h0000_0010);
      while (monitor_lines < longint'(BufferLines) * 3 / 2 + 37) @(posedge clk);
    end
    end_capture();
    check_capture_registers();
    // the buffer's lines are the packer's, which top_codec_ring_wrap checks over APB, so the decoders read them
    // from the monitor's copy
    total_lines = monitor_lines + (open_line_used() ? 1 : 0);
    last_block = (total_lines - 1) / LinesPerBlock;
    first_seq = last_block + 1 - BufferBlocks;
    expect_reg(RegOldestLine, 32'((first_seq * LinesPerBlock) % BufferLines), '1,
               "OLDEST_LINE against the blocks the packer wrote");
    total_records = pd_dpi_dec_count(mon_dec, CountRecords);
    // run members written in a later block than records stamped after them
    straddling = 0;
    block_of_last = 0;
    latest_ts = 0;
    block_latest_ts = 0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == 'h100) full.push_back('{key: {field_a[60:0], 3'(subch)}, ts: ts, row: field_b});
      if (kind == 'h100 && line / LinesPerBlock != block_of_last) begin
        block_of_last = line / LinesPerBlock;
        block_latest_ts = latest_ts;
      end
      if (kind == 'h100 && subch == 0 && ts < block_latest_ts) straddling++;
      if (kind == 'h100 && ts > latest_ts) latest_ts = ts;
    end
    if (runs) begin
      $display("blocks: %0d refresh-run members written in a later block than records stamped after them",
               straddling);
      check(straddling > 0, "no refresh run crossed a block boundary");
    end
    check(full.size() == pd_dpi_dec_count(mon_dec, CountCommands), "monitor kept fewer commands than it decoded");
    block_dec = pd_dpi_dec_new(sb, NumSubch, TsWidth, "block");
    pd_dpi_dec_codec(block_dec, int'(codec_on));
    pd_dpi_dec_verbose(block_dec, 0);
    unavailable = 0;
    for (longint unsigned block = first_seq; block <= last_block; block++) begin
      int new_errors;
      int suffix;
      int bad;
      longint unsigned records;
      pd_dpi_dec_begin(block_dec, 0, 1, capture_offset);
      pd_dpi_dec_keep(block_dec, 1);
      new_errors = 0;
      for (longint unsigned l = block * LinesPerBlock; l < total_lines; l++) begin
        if (l == total_lines - 1) new_errors += pd_dpi_dec_tail(block_dec, shadow[l]);
        else new_errors += pd_dpi_dec_line(block_dec, shadow[l]);
      end
      new_errors += pd_dpi_dec_finish(block_dec, 1, 0);
      check(new_errors == 0, $sformatf("decoder from block %0d: %0d errors", block, new_errors));
      records = pd_dpi_dec_count(block_dec, CountFirstCount) + pd_dpi_dec_count(block_dec, CountRecords);
      check(records == total_records, $sformatf("decoder from block %0d: sync count %0d and %0d records, %0d packed",
                                                block, pd_dpi_dec_count(block_dec, CountFirstCount),
                                                pd_dpi_dec_count(block_dec, CountRecords), total_records));
      // its commands are the tail of the full list, with every row it holds equal
      suffix = full.size() - int'(pd_dpi_dec_count(block_dec, CountCommands));
      bad = 0;
      while (pd_dpi_dec_pop(block_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
        coded_cmd_t want;
        if (kind != 'h100) continue;
        if (suffix < 0 || suffix >= full.size()) begin
          bad++;
          continue;
        end
        want = full[suffix];
        suffix++;
        if (want.key != {field_a[60:0], 3'(subch)} || want.ts != ts) begin
          bad++;
        end else if (field_b[33]) begin
          unavailable++;
          if (!want.row[32]) bad++;
        end else if (field_b[32:0] != want.row[32:0]) begin
          bad++;
        end
      end
      check(bad == 0, $sformatf("decoder from block %0d: %0d commands differ from the full decode", block, bad));
    end
    $display("blocks: decoded from each of blocks %0d to %0d, %0d rows not yet available", first_seq, last_block,
             unavailable);
    pd_dpi_dec_free(block_dec);
  endtask

  // Refresh runs closed by time loads. A PREab, then one to three REFab of one rank at phase 3, 24 CK apart,
  // on subchannel 0, 1 or both, then two or three loads, the first 1 to 8 clocks after the last member and the
  // others 1 to 16 clocks apart. The PREab takes the absolute time after the previous case's loads, so the run
  // is coded with a delta. Each run must be written ahead of the first load's time-load record, and each load
  // must give its own record. The decoder checks every timestamp, the order of internal time and the absolute
  // time of the first command after a load.
  typedef struct {
    int members;
    int offset;
    int spacing;
    int first_load;
    int commands;
  } load_run_case_t;

  function automatic longint unsigned load_run_value(int n);
    return ((n % 2 == 0) ? 64'h0000_4000_0000_0000 : 64'h0000_0100_0000_0000) + longint'(n) * 64'h0000_0001_0001_1008;
  endfunction

  task automatic load_run_clock(input bundle_t bundle, input bit load, input longint unsigned value);
    planned_load_t planned;
    planned.load = load;
    planned.value = value;
    bundle_queue.push_back(bundle);
    load_queue.push_back(planned);
  endtask

  task automatic run_codec_load_runs();
    load_run_case_t cases [$];
    string which;
    bit on_subch [NumSubch];
    int subchannels;
    int loads;
    int members_min;
    int members_max;
    int offset_min;
    int offset_max;
    int spacing_min;
    int spacing_max;
    int load_count;
    longint unsigned issued;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    longint unsigned load_index [$];
    longint unsigned last_command [$];
    int case_of_command;
    int commands_seen;
    int late;
    int late_by_spacing [];
    longint unsigned queued;
    bit verbose;
    check(codec_on, "the load-run test needs +codec and a build with the codec");
    if (!$value$plusargs("load_subch=%s", which)) which = "0";
    if (!$value$plusargs("loads=%d", loads)) loads = 2;
    if (!$value$plusargs("members_min=%d", members_min)) members_min = 1;
    if (!$value$plusargs("members_max=%d", members_max)) members_max = 3;
    if (!$value$plusargs("offset_min=%d", offset_min)) offset_min = 1;
    if (!$value$plusargs("offset_max=%d", offset_max)) offset_max = 8;
    if (!$value$plusargs("spacing_min=%d", spacing_min)) spacing_min = 1;
    if (!$value$plusargs("spacing_max=%d", spacing_max)) spacing_max = 16;
    for (int s = 0; s < NumSubch; s++) on_subch[s] = 1'b0;
    case (which)
      "0": on_subch[0] = 1'b1;
      "1": if (NumSubch > 1) on_subch[1] = 1'b1;
      "both": begin
        on_subch[0] = 1'b1;
        if (NumSubch > 1) on_subch[1] = 1'b1;
      end
      default: check(1'b0, $sformatf("unknown +load_subch=%s", which));
    endcase
    subchannels = 0;
    for (int s = 0; s < NumSubch; s++) subchannels += on_subch[s] ? 1 : 0;
    check(subchannels > 0, $sformatf("+load_subch=%s names no subchannel of the build", which));
    traffic = TrafficIdle;
    skid_limit = 0;
    pd_dpi_dec_keep(mon_dec, 1);
    begin_capture(32'h0);

    // every case queued at once, the loads in step with the bundles
    load_count = 0;
    issued = 0;
    queued = 0;
    verbose = $test$plusargs("load_runs_verbose");
    for (int members = members_min; members <= members_max; members++) begin
      for (int offset = offset_min; offset <= offset_max; offset++) begin
        for (int spacing = spacing_min; spacing <= spacing_max; spacing++) begin
          load_run_case_t run_case;
          int last;
          int end_clock;
          last = 4 + 3 * (members - 1);
          end_clock = last + offset + (loads - 1) * spacing;
          run_case = '{members: members, offset: offset, spacing: spacing, first_load: load_count,
                       commands: (members + 1) * subchannels};
          cases.push_back(run_case);
          // the first bundle leaves the queue at the next edge
          if (verbose) begin
            $display("load runs: case %0d, %0d member(s), loads %0d and %0d clocks after the last member, first member in clock %0d (%0t)",
                     cases.size() - 1, members, offset, offset + spacing, cycle + 5 + queued,
                     $time + 10 * (queued + 5));
          end
          for (int c = 0; c <= end_clock + 12; c++) begin
            bundle_t bundle;
            bit load;
            bundle = '0;
            for (int s = 0; s < NumSubch; s++) begin
              int rank;
              int phase;
              if (!on_subch[s]) continue;
              // with both subchannels running, subchannel 1 takes another rank and phase
              rank = (s == 0 || which != "both") ? 0 : int'(Cfg.NumRanks) - 1;
              phase = (s == 0 || which != "both") ? 3 : 5;
              if (c == 0) begin
                bundle[s][1] = refresh_slot(CmdPreAb, rank, 0, 0);
                issued++;
              end else if (c >= 4 && c <= last && (c - 4) % 3 == 0) begin
                bundle[s][phase] = refresh_slot(CmdRefAb, rank, 0, 0);
                issued++;
              end
            end
            load = c >= last + offset && c <= end_clock && (c - last - offset) % spacing == 0;
            load_run_clock(bundle, load, load_run_value(load_count));
            queued++;
            if (load) load_count++;
          end
        end
      end
    end
    wait_bundles();
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountCommands) == issued,
          $sformatf("%0d commands decoded, %0d issued", pd_dpi_dec_count(mon_dec, CountCommands), issued));
    check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == longint'(load_count),
          $sformatf("%0d time-load records for %0d loads", pd_dpi_dec_count(mon_dec, CountTimeLoads), load_count));

    // the record of each case's run against its first time-load record
    case_of_command = 0;
    commands_seen = 0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindTimeLoad) load_index.push_back(index);
      if (kind == KindCommand) begin
        while (case_of_command < cases.size() && commands_seen >= cases[case_of_command].commands) begin
          case_of_command++;
          commands_seen = 0;
        end
        if (last_command.size() <= case_of_command) last_command.push_back(index);
        else if (index > last_command[case_of_command]) last_command[case_of_command] = index;
        commands_seen++;
      end
    end
    late = 0;
    late_by_spacing = new[spacing_max + 1];
    for (int k = 0; k <= spacing_max; k++) late_by_spacing[k] = 0;
    foreach (cases[i]) begin
      if (i >= last_command.size() || cases[i].first_load >= load_index.size()) break;
      if (last_command[i] > load_index[cases[i].first_load]) begin
        late++;
        late_by_spacing[cases[i].spacing]++;
        if (late <= 12) begin
          check(1'b0, $sformatf("run of %0d member(s), first load %0d clocks after its last member, loads %0d clocks apart: run record %0d after time-load record %0d",
                                cases[i].members, cases[i].offset, cases[i].spacing, last_command[i],
                                load_index[cases[i].first_load]));
        end
      end
    end
    $display("load runs: subchannels %s, %0d cases, %0d commands, %0d loads, %0d runs written after the first load",
             which, cases.size(), issued, load_count, late);
    for (int k = spacing_min; k <= spacing_max; k++) begin
      $display("load runs: loads %0d clocks apart, %0d of %0d runs written after the first load", k, late_by_spacing[k],
               (members_max - members_min + 1) * (offset_max - offset_min + 1));
    end
    check(late == 0, $sformatf("%0d of %0d runs written after the first load that follows them", late, cases.size()));
  endtask
