  // Violation latency: from the edge that samples the later command to the
  // edge that writes the last line holding its violation record. The lines
  // of the capture are kept as written and parsed from the first sync record.
  bit latency_on;
  longint unsigned latency_sample_cycle;
  longint unsigned latency_write_cycle;
  bit latency_sampled;
  bit latency_written;
  line_t latency_lines [longint unsigned];
  longint unsigned latency_closed;

  function automatic int record_bytes(bit [7:0] kind, bit [15:0] context_length);
    if (kind == 8'h00) return 1;
    if (kind >= 8'h01 && kind <= 8'h10) return 12;
    case (kind)
      8'h11: return 24 + int'(context_length);
      8'h12: return 16;
      8'h13: return 24;
      8'h14: return 32;
      8'h15: return 16;
      default: return 0;
    endcase
  endfunction

  function automatic bit [7:0] trace_byte(longint unsigned index);
    longint unsigned line;
    line = index / 64;
    if (!latency_lines.exists(line)) return 8'h00;
    return latency_lines[line][8*(index%64)+:8];
  endfunction

  // true once a violation record of the rule lies whole in written lines
  function automatic bit violation_written(int rule);
    longint unsigned offset;
    longint unsigned end_offset;
    end_offset = 64 * (latency_closed + 1);
    offset = 0;
    while (offset < end_offset) begin
      bit [7:0] kind;
      int length;
      kind = trace_byte(offset);
      length = record_bytes(kind, {trace_byte(offset + 3), trace_byte(offset + 2)});
      if (length == 0) return 1'b0;
      if (kind == 8'h14 && trace_byte(offset + 1) == 8'(rule)) begin
        return offset + 32 <= end_offset && latency_lines.exists((offset + 31) / 64);
      end
      offset += longint'(length);
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_ni && latency_on) begin
      for (int p = 0; p < 8; p++) begin
        if (!latency_sampled && tap[0][p].valid && int'(tap[0][p].cmd) == CmdRd) begin
          latency_sampled = 1'b1;
          latency_sample_cycle = cycle;
        end
      end
      for (int i = 0; i < LinesPerClock; i++) begin
        if (dut.packer_lines[i].valid) begin
          latency_lines[latency_closed] = dut.packer_lines[i].data;
          latency_closed++;
        end
      end
      if (dut.packer_open_line.valid) begin
        latency_lines[latency_closed] = dut.packer_open_line.data;
      end
      if (latency_sampled && !latency_written && violation_written(RuleRcd)) begin
        latency_written = 1'b1;
        latency_write_cycle = cycle;
      end
    end
  end

  task automatic run_viol_latency();
    bundle_t bundle;
    pd_slot_t slot;
    longint unsigned latency;
    int waited;
    for (int n = 0; n < NumTimingRegs; n++) begin
      apb_write(RegTiming0 + 16'(4 * n), 32'h0);
    end
    apb_write(RegTiming0 + 16'(4 * TimingRcd), 32'd100);
    apb_write(RegTiming0 + 16'(4 * TimingRaaMmt), 32'hFFFF);
    latency_lines.delete();
    latency_closed = 0;
    latency_sampled = 1'b0;
    latency_written = 1'b0;
    latency_on = 1'b1;
    begin_capture(32'h0000_0004);
    quiet(64);

    // ACT, then a RD to its bank 16 CK later, against a tRCD of 100
    slot = '0;
    slot.valid = 1'b1;
    slot.cmd = pd_cmd_e'(CmdAct);
    slot.addr = pd_addr_t'(18'h00123);
    bundle = '0;
    bundle[0][0] = slot;
    bundle_queue.push_back(bundle);
    bundle = '0;
    bundle_queue.push_back(bundle);
    slot.cmd = pd_cmd_e'(CmdRd);
    slot.addr = pd_addr_t'(11'h010);
    bundle[0][0] = slot;
    bundle_queue.push_back(bundle);

    waited = 0;
    while (!latency_written && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    latency_on = 1'b0;
    check(latency_sampled, "the RD was never sampled");
    check(latency_written, "no RCD violation record reached the buffer within 200 clocks");
    if (latency_sampled && latency_written) begin
      latency = latency_write_cycle - latency_sample_cycle;
      $display("violation latency: %0d clocks from the sampling edge to the line write", latency);
      check(latency <= ViolationLatencyLimit,
            $sformatf("violation latency %0d clocks, above %0d", latency, ViolationLatencyLimit));
    end
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountViolations) == 1,
          $sformatf("%0d violation records decoded, expected one", pd_dpi_dec_count(mon_dec, CountViolations)));
  endtask
