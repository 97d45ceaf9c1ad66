  // ---------------------------------------------------------------------------------------------------------
  // Command codes outside the command table (Ports): 0 and 17 to 31 are captured as they are. First the
  // plain case: code 0 at phase 0 of subchannel 0 in one clock and code 17 four clocks later, both at rank,
  // bank group and bank 0 with addr 0x1234, among ACT, RD and PREpb of subchannel 0 in the clocks between
  // and after. Then random traffic in which some one-CK commands of every subchannel carry such a code,
  // with ap and addr random. Every command must decode exactly once with every tap field at its timestamp,
  // from the packer's lines and from the APB readout, and each code must decode as often as it was written.
  // With +outside_filter two exclude filters of subchannel 0 remove codes 17 and 31, which they must see
  // in the record's cmd field as they are.

  localparam int OutsideCaseClocks = 12;

  function automatic bundle_t outside_case_bundle(int k);
    bundle_t bundle;
    int bank;
    bundle = '0;
    bank = k % int'(Cfg.NumBanksPerGroup);
    if (k == 0 || k == 4) begin
      bundle[0][0] = refresh_slot((k == 0) ? 0 : 17, 0, 0, 0);
      bundle[0][0].addr = pd_addr_t'(18'h1234);
    end
    bundle[0][1] = refresh_slot(CmdAct, 0, 1, bank);
    bundle[0][1].addr = pd_addr_t'($urandom_range(18'h3FFFF));
    bundle[0][4] = refresh_slot(CmdRd, 0, 1, bank);
    bundle[0][4].addr = pd_addr_t'($urandom_range(11'h7FF));
    bundle[0][7] = refresh_slot(CmdPrePb, 0, 1, bank);
    if (NumSubch > 1) bundle[1][k % 8] = refresh_slot(CmdPrePb, 0, k % int'(Cfg.NumBankGroups), 0);
    return bundle;
  endfunction

  // decoded commands by code, and how many carry the key of one of the two plain-case commands
  function automatic void outside_decoded(chandle dec, output longint unsigned by_code [32],
                                          output int plain_zero, output int plain_seventeen);
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    for (int code = 0; code < 32; code++) by_code[code] = 0;
    plain_zero = 0;
    plain_seventeen = 0;
    while (pd_dpi_dec_pop(dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind != KindCommand) continue;
      by_code[int'(field_a[4:0])]++;
      if (subch == 0 && field_a == (longint'(18'h1234) << 15)) plain_zero++;
      if (subch == 0 && field_a == ((longint'(18'h1234) << 15) | 17)) plain_seventeen++;
    end
  endfunction

  task automatic run_outside_codes();
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    longint unsigned monitor_by_code [32];
    longint unsigned readout_by_code [32];
    longint unsigned outside_written;
    longint unsigned outside_monitor;
    longint unsigned outside_readout;
    longint unsigned written;
    int plain_zero;
    int plain_seventeen;
    int readout_zero;
    int readout_seventeen;
    int percent;
    bit filter;
    if (!$value$plusargs("outside_percent=%d", percent)) percent = 15;
    filter = $test$plusargs("outside_filter");
    for (int code = 0; code < 32; code++) logged_by_code[code] = 0;
    traffic = TrafficIdle;
    density = (NumSubch > 2) ? 440 / NumSubch : 220;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    pd_dpi_dec_keep(mon_dec, 1);
    pd_dpi_dec_keep(buf_dec, 1);
    if (filter) begin
      qual_on = 1'b1;
      qual_clear_filters();
      for (int f = 0; f < 2; f++) begin
        qual_filter_t exclude;
        exclude = '{default: '0};
        exclude.enable = 1'b1;
        exclude.exclude = 1'b1;
        exclude.mask[RawCmd+:5] = 5'h1F;
        exclude.match[RawCmd+:5] = (f == 0) ? 5'd17 : 5'd31;
        qual_write_filter(0, f, exclude);
      end
    end
    begin_capture(32'h0);

    // the plain case
    for (int k = 0; k < OutsideCaseClocks; k++) bundle_queue.push_back(outside_case_bundle(k));
    idle_clocks(20);
    wait_bundles();

    // random traffic with outside codes mixed in
    outside_percent = percent;
    traffic = TrafficRandom;
    repeat (1500 / Shorten) @(posedge clk);
    outside_percent = 0;
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "random traffic under the skid limit produced gaps");
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
    check(pd_dpi_dec_count(buf_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          $sformatf("readout decodes %0d commands, the monitor %0d", pd_dpi_dec_count(buf_dec, CountCommands),
                    pd_dpi_dec_count(mon_dec, CountCommands)));

    outside_decoded(mon_dec, monitor_by_code, plain_zero, plain_seventeen);
    outside_decoded(buf_dec, readout_by_code, readout_zero, readout_seventeen);
    check(plain_zero == 1, $sformatf("code 0 of the plain case decoded %0d times from the packer's lines", plain_zero));
    check(plain_seventeen == (filter ? 0 : 1),
          $sformatf("code 17 of the plain case decoded %0d times from the packer's lines", plain_seventeen));
    check(readout_zero == 1 && readout_seventeen == plain_seventeen,
          $sformatf("codes 0 and 17 of the plain case decoded %0d and %0d times from the APB readout", readout_zero,
                    readout_seventeen));
    if (filter) check(qual_filtered[0] > 0, "the filters of codes 17 and 31 removed no command");
    outside_written = 0;
    outside_monitor = 0;
    outside_readout = 0;
    written = 0;
    for (int code = 0; code < 32; code++) begin
      written += logged_by_code[code];
      if (code == 0 || code > 16) begin
        outside_written += logged_by_code[code];
        outside_monitor += monitor_by_code[code];
        outside_readout += readout_by_code[code];
        if (!filter || NumSubch > 1 || (code != 17 && code != 31)) begin
          check(logged_by_code[code] > 0, $sformatf("code %0d was never written", code));
        end
      end
      if (logged_by_code[code] != monitor_by_code[code] || logged_by_code[code] != readout_by_code[code]) begin
        check(1'b0, $sformatf("code %0d: %0d written, %0d decoded from the packer's lines, %0d from the APB readout",
                              code, logged_by_code[code], monitor_by_code[code], readout_by_code[code]));
      end
    end
    $display("outside codes: %0d of %0d written commands, %0d decoded from the packer's lines and %0d from the APB readout, %0d filtered",
             outside_written, written, outside_monitor, outside_readout, qual_filtered[0]);
    if (filter) begin
      qual_clear_filters();
      qual_on = 1'b0;
    end
    pd_dpi_dec_keep(mon_dec, 0);
    pd_dpi_dec_keep(buf_dec, 0);
  endtask
