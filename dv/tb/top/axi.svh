  // AXI drain
  localparam logic [15:0] RegDrainCtrl = 16'h4000;
  localparam logic [15:0] RegRingBaseLo = 16'h4004;
  localparam logic [15:0] RegRingBaseHi = 16'h4008;
  localparam logic [15:0] RegRingSize = 16'h400C;
  localparam logic [15:0] RegWritePtr = 16'h4010;
  localparam logic [15:0] RegReadPtr = 16'h4014;
  localparam logic [15:0] RegTimeout = 16'h4018;
  localparam logic [15:0] RegThreshold = 16'h401C;
  localparam logic [15:0] RegDrainStatus = 16'h4020;
  localparam logic [15:0] RegOutstanding = 16'h4024;
  localparam logic [15:0] RegErrorPtr = 16'h4028;
  localparam logic [15:0] RegLinesSent = 16'h402C;
  localparam logic [15:0] RegHoldClocks = 16'h4030;
  localparam int unsigned DrainBusy = 0;
  localparam int unsigned DrainError = 1;
  localparam int unsigned DrainSizeError = 4;
  localparam int unsigned DrainClamped = 5;
  localparam int unsigned DrainWaiting = 6;
  localparam int unsigned DrainWrapped = 7;
  localparam int unsigned DrainHeld = 8;
  localparam int unsigned IrqDrainError = 5;
  localparam int unsigned IrqRingThreshold = 6;
  localparam logic [31:0] CtrlAxi = 32'h0000_0020;
  localparam longint unsigned AxiLap = 64'h8000_0000;
  localparam int AxiSlotLines = 16 * AxiWidth / 512;
  localparam int StagingLines = BufferLines - LinesPerBlock;

  longint unsigned axi_base;
  longint unsigned axi_size;
  bit axi_fifo;
  chandle axi_dec;
  longint unsigned axi_stop_clock;
  longint unsigned axi_stop_beats;
  bit [511:0] axi_pending;
  bit axi_pending_valid;
  longint unsigned axi_fed;

  // random stalls on AW, W and B in percent, and the B latency range in clocks
  function automatic void axi_bus(int aw, int w, int b, int latency_min, int latency_max);
    axi_mem.aw_stall_percent = aw;
    axi_mem.w_stall_percent = w;
    axi_mem.b_stall_percent = b;
    axi_mem.b_latency_min = latency_min;
    axi_mem.b_latency_max = latency_max;
  endfunction

  import "DPI-C" function void pd_dpi_dec_line_pad(input chandle dec, input int allow);

  task automatic axi_program(input longint unsigned base, input longint unsigned size, input bit fifo,
                             input int timeout);
    if (axi_dec == null) axi_dec = pd_dpi_dec_new(sb, NumSubch, TsWidth, "memory");
    pd_dpi_dec_line_pad(mon_dec, int'(timeout != 0));
    pd_dpi_dec_line_pad(axi_dec, int'(timeout != 0));
    axi_base = base;
    axi_size = size;
    axi_fifo = fifo;
    apb_write(RegDrainCtrl, 32'(fifo));
    apb_write(RegRingBaseLo, 32'(base) & 32'hFFFF_F000);
    apb_write(RegRingBaseHi, 32'(base >> 32) & 32'h0000_FFFF);
    apb_write(RegRingSize, 32'(size) & 32'h3FFF_F000);
    apb_write(RegTimeout, 32'(timeout));
  endtask

  // a capture in AXI mode, with the memory model expecting the first burst at the ring base
  task automatic axi_begin(input logic [31:0] ctrl);
    pd_dpi_dec_codec(axi_dec, int'(codec_on));
    axi_mem.start_ring(axi_base, axi_size, axi_fifo);
    apb_write(RegHoldClocks, 32'h0);
    begin_capture(ctrl | CtrlAxi);
  endtask

  task automatic axi_wait_idle(input int limit);
    logic [31:0] status;
    int waited;
    waited = 0;
    forever begin
      apb_read(RegDrainStatus, status);
      if (!status[DrainBusy] || waited > limit) break;
      repeat (20) @(posedge clk);
      waited += 20;
    end
    check(!status[DrainBusy], $sformatf("DRAIN_STATUS 0x%08h: still busy %0d clocks after the end of capture",
                                        status, waited));
    check(axi_mem.outstanding == 0, $sformatf("DRAIN_STATUS.busy low with %0d bursts outstanding at the memory",
                                              axi_mem.outstanding));
  endtask

  // software stop, then the tail is sent and every burst answered
  task automatic axi_end();
    traffic = TrafficIdle;
    drain();
    stop_capture();
    axi_stop_clock = axi_mem.clock;
    axi_stop_beats = axi_mem.beats;
    repeat (QuietClocks) @(posedge clk);
    finish_monitor(1'b0, 1'b0);
    axi_wait_idle(20000);
  endtask

  // WRITE_PTR and LINES_SENT against the OKAY responses the memory gave
  task automatic axi_check_pointers();
    logic [31:0] value;
    longint unsigned acked;
    acked = axi_mem.acked_bytes;
    expect_reg(RegWritePtr, 32'(acked % axi_size) | ((acked / axi_size) % 2 == 1 ? 32'(AxiLap) : 32'h0), '1,
               $sformatf("WRITE_PTR after %0d bytes acknowledged", acked));
    expect_reg(RegLinesSent, 32'(acked / 64), '1, "LINES_SENT");
  endtask

  // every line the packer closed went to memory, and the capture's own counters agree
  task automatic axi_check_sent(input longint unsigned lines);
    logic [31:0] value;
    check(lines == monitor_lines || (open_pending && lines == monitor_lines + 1),
          $sformatf("%0d lines acknowledged, the packer closed %0d (open line %s)", lines, monitor_lines,
                    open_pending ? "pending" : "none"));
    expect_reg(RegRecords, 32'(pd_dpi_dec_count(mon_dec, CountRecords)), '1, "RECORDS");
    for (int s = 0; s < NumSubch; s++) begin
      expect_reg(RegSkidDrops0 + 16'(4 * s), 32'(pd_dpi_dec_count(mon_dec, CountSkidLost0 + s)), '1,
                 $sformatf("SKID_DROPS%0d against the skid gap records", s));
      expect_reg(RegTraceDrops0 + 16'(4 * s), 32'(pd_dpi_dec_count(mon_dec, CountTraceLost0 + s)), '1,
                 $sformatf("TRACE_DROPS%0d against the trace FIFO gap records", s));
    end
  endtask

  // trace line n of the capture from memory, checked against the line the packer wrote
  function automatic bit [511:0] axi_line(longint unsigned n);
    bit [511:0] data;
    longint unsigned addr;
    addr = axi_base + 64 * (n % (axi_size / 64));
    data = axi_mem.read_line(addr);
    if (!shadow.exists(n)) begin
      check(1'b0, $sformatf("memory line %0d at 0x%0h was never seen at the packer", n, addr));
    end else if (shadow[n] != data) begin
      int word;
      word = 0;
      while (word < 15 && shadow[n][32*word+:32] == data[32*word+:32]) word++;
      check(1'b0, $sformatf("memory line %0d at 0x%0h differs from the packer at word %0d: 0x%08h, packer 0x%08h", n,
                            addr, word, data[32*word+:32], shadow[n][32*word+:32]));
    end
    if (n % LinesPerBlock == 0) begin
      check(data[7:0] == 8'(KindSync) && longint'(data[63:32]) == n / LinesPerBlock,
            $sformatf("memory line %0d does not start with the sync record of block %0d", n, n / LinesPerBlock));
    end
    return data;
  endfunction

  // incremental decode of memory lines, the last one fed as the tail
  task automatic axi_decode_begin(input bit from_capture_start);
    pd_dpi_dec_begin(axi_dec, int'(from_capture_start), int'(from_capture_start && capture_offset_known),
                     capture_offset);
    if (from_capture_start) pd_dpi_dec_reference(axi_dec, capture_reference);
    axi_pending_valid = 1'b0;
    axi_fed = 0;
  endtask

  task automatic axi_decode_line(input longint unsigned n);
    int new_errors;
    if (axi_pending_valid) begin
      new_errors = pd_dpi_dec_line(axi_dec, axi_pending);
      check(new_errors == 0, $sformatf("memory decoder: %0d errors in line %0d", new_errors, axi_fed));
    end
    axi_pending = axi_line(n);
    axi_pending_valid = 1'b1;
    axi_fed++;
  endtask

  task automatic axi_decode_finish(input bit head_open, input bit tail_open);
    int new_errors;
    if (axi_pending_valid) begin
      new_errors = pd_dpi_dec_tail(axi_dec, axi_pending);
      check(new_errors == 0, $sformatf("memory decoder: %0d errors in the last line", new_errors));
    end
    axi_pending_valid = 1'b0;
    new_errors = pd_dpi_dec_finish(axi_dec, int'(head_open), int'(tail_open));
    check(new_errors == 0, $sformatf("memory scoreboard: %0d errors", new_errors));
    pd_dpi_dec_report(axi_dec);
  endtask

  task automatic axi_read_ring(input longint unsigned first, input longint unsigned count, input bit head_open,
                               input bit tail_open);
    $display("[%0t] memory readout: lines %0d to %0d of the capture, ring of %0d lines", $time, first,
             first + count - 1, axi_size / 64);
    axi_decode_begin(first == 0);
    for (longint unsigned n = first; n < first + count; n++) axi_decode_line(n);
    axi_decode_finish(head_open, tail_open);
  endtask

  // short bursts only once a flush has begun
  function automatic void axi_check_early(longint unsigned flush_clock, string what);
    foreach (axi_mem.burst_log[i]) begin
      if (axi_mem.burst_log[i].early_end && axi_mem.burst_log[i].clock < flush_clock) begin
        check(1'b0, $sformatf("%s: burst %0d at 0x%0h of %0d beats ends inside its slot before any flush",
                              what, axi_mem.burst_log[i].index, axi_mem.burst_log[i].addr,
                              axi_mem.burst_log[i].len + 1));
      end
    end
  endfunction

  // with the channels ready, the tail's last beat within 64 clocks and one a beat of the stop
  function automatic void axi_check_flush_time();
    longint unsigned tail_beats;
    longint unsigned taken;
    tail_beats = axi_mem.beats - axi_stop_beats;
    taken = axi_mem.last_beat_clock > axi_stop_clock ? axi_mem.last_beat_clock - axi_stop_clock : 0;
    $display("flush: %0d beats sent after the stop, the last %0d clocks after it", tail_beats, taken);
    // one clock of slack for the order of the testbench's and the memory's processes at the stop edge
    check(taken <= 64 + tail_beats + 1, $sformatf("the last beat of the tail came %0d clocks after the stop, limit %0d",
                                                  taken, 64 + tail_beats));
  endfunction

  function automatic void axi_report(string what);
    $display("memory %s: %0d bursts (%0d short, %0d ending inside their slot), %0d beats, %0d responses (%0d errors), %0d bytes acknowledged, at most %0d outstanding, %0d protocol errors",
             what, axi_mem.bursts, axi_mem.short_bursts, axi_mem.early_bursts, axi_mem.beats, axi_mem.answers,
             axi_mem.error_answers, axi_mem.acked_bytes, axi_mem.max_outstanding, axi_mem.protocol_errors);
  endfunction

  // light random traffic, under the bus rate of the narrowest width with stalls
  function automatic void axi_light_traffic();
    traffic = TrafficRandom;
    density = 60 * AxiWidth / 256 * 2 / NumSubch;
    if (density > 220) density = 220;
    if (density < 10) density = 10;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
  endfunction

  function automatic longint unsigned axi_ring_at(int index);
    return 64'h0000_0004_0000_0000 + 64'h0010_0000 * longint'(index);
  endfunction

  task automatic run_axi_drain();
    logic [31:0] value;
    expect_reg(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after reset");
    expect_reg(RegDrainStatus, 32'h0, '1, "DRAIN_STATUS after reset");
    axi_bus(20, 20, 20, 2, 60);
    axi_program(axi_ring_at(1), 64 * 1024, 1'b0, 0);
    axi_light_traffic();
    axi_begin(32'h0);
    repeat (2000 / Shorten) @(posedge clk);
    system_time_load(64'h0000_0000_0040_0000, 1'b1);
    repeat (1000 / Shorten) @(posedge clk);
    axi_end();
    axi_report("drain");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_check_early(axi_stop_clock, "steady drain");
    check(axi_mem.bursts >= 4, $sformatf("only %0d bursts", axi_mem.bursts));
    apb_read(RegDrainStatus, value);
    check(value == 32'h0, $sformatf("DRAIN_STATUS 0x%08h after a clean capture", value));
    expect_reg(RegHoldClocks, 32'h0, '1, "HOLD_CLOCKS under light traffic");
    expect_reg(RegOutstanding, 32'h0, '1, "OUTSTANDING when idle");
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
    check(pd_dpi_dec_count(axi_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "memory and monitor decode different numbers of commands");
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "light traffic produced gaps");
  endtask


  task automatic run_axi_outstanding();
    logic [31:0] value;
    int waited;
    axi_bus(0, 0, 0, 1, 1);
    axi_mem.hold_b = 1'b1;
    axi_program(axi_ring_at(2), 128 * 1024, 1'b0, 0);
    traffic = TrafficFull;
    full_count = 3;
    skid_limit = SkidSafeLimit;
    axi_begin(32'h0);
    waited = 0;
    while (axi_mem.outstanding < 32 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    check(axi_mem.max_outstanding == 32, $sformatf("%0d bursts outstanding at most with no response, expected 32",
                                                   axi_mem.max_outstanding));
    expect_reg(RegOutstanding, 32'd32, 32'h3F, "OUTSTANDING with 32 bursts waiting for their response");
    expect_reg(RegWritePtr, 32'h0, '1, "WRITE_PTR before any response");
    traffic = TrafficIdle;
    repeat (20) @(posedge clk);
    axi_mem.hold_b = 1'b0;
    axi_bus(10, 10, 30, 100, 600);
    axi_light_traffic();
    repeat (1500) @(posedge clk);
    axi_end();
    axi_report("outstanding");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_check_early(axi_stop_clock, "outstanding");
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "gaps before the staging buffer could fill");
  endtask

  // trigger mode without a trigger wraps the memory ring; the ring is read from the first block after WRITE_PTR
  task automatic run_axi_ring_wrap();
    logic [31:0] value;
    longint unsigned total;
    longint unsigned first;
    longint unsigned ring_lines;
    int waited;
    axi_bus(10, 10, 10, 2, 80);
    axi_program(axi_ring_at(3), 16 * 1024, 1'b0, 0);
    ring_lines = axi_size / 64;
    traffic = TrafficRandom;
    density = 100;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    axi_begin(32'h0000_0010);
    waited = 0;
    while (axi_mem.acked_bytes < 3 * axi_size + 5000 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    axi_end();
    axi_report("ring wrap");
    axi_check_pointers();
    total = axi_mem.acked_bytes / 64;
    axi_check_sent(total);
    axi_check_early(axi_stop_clock, "ring wrap");
    apb_read(RegDrainStatus, value);
    check(value[DrainWrapped] && !value[DrainError], $sformatf("DRAIN_STATUS 0x%08h after three laps", value));
    first = (total - ring_lines + LinesPerBlock - 1) / LinesPerBlock * LinesPerBlock;
    axi_read_ring(first, total - first, 1'b1, 1'b0);
    check(pd_dpi_dec_count(axi_dec, CountFirstSeq) == first / LinesPerBlock,
          $sformatf("ring starts at block %0d, expected %0d", pd_dpi_dec_count(axi_dec, CountFirstSeq),
                    first / LinesPerBlock));
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "gaps while the ring wrapped");
  endtask

  // software reads behind the drain; READ_PTR holds the drain back when the ring is full
  task automatic axi_fifo_read(inout longint unsigned read_lines);
    logic [31:0] value;
    longint unsigned write_lines;
    longint unsigned ring_lines;
    ring_lines = axi_size / 64;
    apb_read(RegWritePtr, value);
    write_lines = longint'(value[29:0]) / 64;
    // unwrap with the lap bit against what has been read so far
    write_lines += (read_lines / ring_lines) * ring_lines;
    if (value[31] != 1'((read_lines / ring_lines) % 2)) write_lines += ring_lines;
    if (write_lines < read_lines) write_lines += 2 * ring_lines;
    check(write_lines - read_lines <= ring_lines,
          $sformatf("WRITE_PTR 0x%08h is %0d lines ahead of the %0d read", value, write_lines - read_lines,
                    read_lines));
    while (read_lines < write_lines) begin
      axi_decode_line(read_lines);
      read_lines++;
    end
    axi_mem.read_bytes = 64 * read_lines;
    apb_write(RegReadPtr, 32'((64 * read_lines) % axi_size) | ((read_lines / ring_lines) % 2 == 1 ? 32'(AxiLap) : 0));
  endtask

  task automatic run_axi_fifo();
    logic [31:0] value;
    longint unsigned read_lines;
    bit waited_seen;
    bit threshold_seen;
    int rounds;
    axi_bus(10, 10, 10, 2, 40);
    axi_program(axi_ring_at(4), 8 * 1024, 1'b1, 0);
    apb_write(RegThreshold, 32'(axi_size / 2));
    axi_light_traffic();
    density = density * 2;
    axi_begin(32'h0);
    axi_decode_begin(1'b1);
    read_lines = 0;
    waited_seen = 1'b0;
    threshold_seen = 1'b0;
    for (int round = 0; round < 12; round++) begin
      if (round % 4 == 2) begin
        // a long pause fills the ring
        repeat (900) @(posedge clk);
        apb_read(RegDrainStatus, value);
        if (value[DrainWaiting]) waited_seen = 1'b1;
        apb_read(RegIrqStatus, value);
        if (value[IrqRingThreshold]) threshold_seen = 1'b1;
      end else begin
        repeat ($urandom_range(250, 50)) @(posedge clk);
      end
      axi_fifo_read(read_lines);
    end
    traffic = TrafficIdle;
    drain();
    stop_capture();
    axi_stop_clock = axi_mem.clock;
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
    axi_report("fifo");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_check_early(axi_stop_clock, "fifo");
    check(read_lines == axi_mem.acked_bytes / 64, $sformatf("%0d lines read, %0d acknowledged", read_lines,
                                                            axi_mem.acked_bytes / 64));
    check(read_lines > 2 * axi_size / 64, $sformatf("only %0d lines through a ring of %0d", read_lines,
                                                    axi_size / 64));
    check(waited_seen, "DRAIN_STATUS never showed the drain waiting on READ_PTR");
    check(threshold_seen, "IRQ_STATUS.ring_threshold not set with the ring full and THRESHOLD at half of it");
    check(pd_dpi_dec_count(axi_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "memory and monitor decode different numbers of commands");
  endtask

  // the idle timeout sends every closed line and the padded open line while capture goes on
  task automatic axi_idle_flush(input int timeout, input string what);
    longint unsigned idle_clock;
    int waited;
    traffic = TrafficIdle;
    idle_clock = axi_mem.clock;
    waited = 0;
    while (waited < timeout + 64 + 16 * 16 + 400) begin
      @(posedge clk);
      waited++;
    end
    check(axi_mem.acked_bytes / 64 == monitor_lines,
          $sformatf("%s: %0d lines acknowledged after the idle timeout, the packer closed %0d", what,
                    axi_mem.acked_bytes / 64, monitor_lines));
    check(!open_line_used(), $sformatf("%s: the open line still holds records after the timeout", what));
    expect_reg(RegRecords, 32'(pd_dpi_dec_count(mon_dec, CountRecords)), '1, {what, ": RECORDS"});
    axi_check_pointers();
  endtask

  task automatic run_axi_tail();
    longint unsigned position;
    axi_bus(15, 15, 15, 2, 50);
    axi_program(axi_ring_at(5), 64 * 1024, 1'b0, 200);
    axi_light_traffic();
    axi_begin(32'h0);
    repeat (700 / Shorten) @(posedge clk);
    axi_idle_flush(200, "first idle");
    position = axi_mem.acked_bytes / 64;
    check(axi_mem.early_bursts >= 1 || position % AxiSlotLines == 0,
          $sformatf("no burst ended inside its slot at the first idle timeout, write position at line %0d", position));
    axi_light_traffic();
    repeat (600 / Shorten) @(posedge clk);
    axi_idle_flush(200, "second idle");
    axi_light_traffic();
    repeat (500 / Shorten) @(posedge clk);
    axi_bus(0, 0, 0, 2, 10);
    axi_end();
    axi_check_flush_time();
    axi_report("tail");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
    check(pd_dpi_dec_count(axi_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "memory and monitor decode different numbers of commands");
  endtask

  // the lines left at the end of capture run across a 4 KiB boundary
  task automatic run_axi_page();
    longint unsigned target;
    longint unsigned position;
    longint unsigned crossing;
    bit split_seen;
    int waited;
    axi_bus(0, 0, 0, 2, 20);
    axi_program(axi_ring_at(6), 64 * 1024, 1'b0, 100);
    traffic = TrafficRandom;
    density = 30;
    max_per_clock = 2;
    skid_limit = SkidSafeLimit;
    axi_begin(32'h0);
    // close lines until the write position is two lines before the end of block 1
    target = 2 * LinesPerBlock - 4;
    waited = 0;
    while (monitor_lines < target && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    axi_idle_flush(100, "flush before the boundary");
    position = axi_mem.acked_bytes / 64;
    $display("page: write position at line %0d after the first flush", position);
    // the lines up to the boundary wait behind a held AW, then capture ends past it
    axi_mem.hold_aw = 1'b1;
    traffic = TrafficRandom;
    while (monitor_lines < 2 * LinesPerBlock + 2 && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    crossing = axi_base + 64 * 2 * LinesPerBlock;
    traffic = TrafficIdle;
    drain();
    stop_capture();
    axi_stop_clock = axi_mem.clock;
    repeat (QuietClocks) @(posedge clk);
    axi_mem.hold_aw = 1'b0;
    finish_monitor(1'b0, 1'b0);
    axi_wait_idle(20000);
    axi_report("page");
    split_seen = 1'b0;
    foreach (axi_mem.burst_log[i]) begin
      if (axi_mem.burst_log[i].addr == crossing && i > 0 &&
          axi_mem.burst_log[i-1].addr + 64 * (longint'(axi_mem.burst_log[i-1].len + 1) * AxiWidth / 512) == crossing &&
          axi_mem.burst_log[i-1].addr % (64 * AxiSlotLines) != 0) begin
        split_seen = 1'b1;
      end
    end
    check(position % AxiSlotLines != 0 && position < 2 * LinesPerBlock,
          $sformatf("the first flush left the write position at line %0d, not inside a slot of block 1", position));
    check(split_seen, "no tail burst ended at the 4 KiB boundary with the next starting on it");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
  endtask

  // an error response in mid-traffic stops the drain; a new capture clears it
  task automatic run_axi_error();
    logic [31:0] value;
    logic [1:0] resp;
    longint unsigned acked;
    int waited;
    if (!$value$plusargs("axi_resp=%d", resp)) resp = 2'b10;
    axi_bus(10, 10, 10, 10, 120);
    axi_mem.error_burst = 12;
    axi_mem.error_resp = resp;
    apb_write(RegIrqEnable, 32'h1 << IrqDrainError);
    axi_program(axi_ring_at(7), 64 * 1024, 1'b0, 0);
    axi_light_traffic();
    axi_begin(32'h0);
    waited = 0;
    while (axi_mem.error_answers == 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(axi_mem.error_answers == 1, "the error response was never given");
    repeat (400) @(posedge clk);
    acked = axi_mem.acked_bytes;
    check(acked == 12 * 16 * AxiWidth / 8, $sformatf("%0d bytes acknowledged before the error, expected 12 bursts",
                                                      acked));
    apb_read(RegDrainStatus, value);
    check(value[DrainError] && value[3:2] == resp && value[DrainBusy],
          $sformatf("DRAIN_STATUS 0x%08h after a response of %0d", value, resp));
    expect_reg(RegErrorPtr, 32'(acked % axi_size), '1, "ERROR_PTR at the failed burst");
    axi_check_pointers();
    apb_read(RegIrqStatus, value);
    check(value[IrqDrainError], $sformatf("IRQ_STATUS 0x%08h: drain error not set", value));
    check(irq, "irq_o low with the drain error enabled and pending");
    axi_end();
    axi_report("error");
    axi_check_pointers();
    // a record can straddle the pointer, so only the whole blocks below it are decoded
    check(acked / 64 >= LinesPerBlock, $sformatf("only %0d lines acknowledged before the error", acked / 64));
    axi_read_ring(0, acked / 64 / LinesPerBlock * LinesPerBlock, 1'b0, 1'b1);
    check(pd_dpi_dec_count(axi_dec, CountCommands) > 0, "nothing decoded before the error");
    apb_write(RegIrqStatus, 32'h1 << IrqDrainError);
    repeat (2) @(posedge clk);
    check(!irq, "irq_o stays high after the drain error was cleared");

    // restart
    axi_mem.error_burst = -1;
    axi_light_traffic();
    axi_begin(32'h0);
    expect_reg(RegDrainStatus, 32'h1, '1, "DRAIN_STATUS after the restart");
    expect_reg(RegErrorPtr, 32'h0, '1, "ERROR_PTR after the restart");
    repeat (1200 / Shorten) @(posedge clk);
    axi_end();
    axi_report("restart");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
    check(pd_dpi_dec_count(axi_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "memory and monitor decode different numbers of commands after the restart");

    // a capture start with RING_SIZE zero stops the drain before any burst
    axi_program(axi_ring_at(7), 0, 1'b0, 0);
    axi_light_traffic();
    axi_begin(32'h0);
    repeat (400) @(posedge clk);
    apb_read(RegDrainStatus, value);
    check(value[DrainSizeError], $sformatf("DRAIN_STATUS 0x%08h with RING_SIZE zero", value));
    apb_read(RegIrqStatus, value);
    check(value[IrqDrainError], $sformatf("IRQ_STATUS 0x%08h: drain error not set by the size error", value));
    check(axi_mem.bursts == 0, $sformatf("%0d bursts with RING_SIZE zero", axi_mem.bursts));
    axi_end();
    check(axi_mem.bursts == 0, $sformatf("%0d bursts after the stop with RING_SIZE zero", axi_mem.bursts));
  endtask

  // a reset with bursts outstanding and a W burst cut short, taken together with the memory
  task automatic run_axi_reset();
    logic [31:0] value;
    longint unsigned bursts_at_reset;
    int waited;
    axi_bus(0, 60, 0, 1, 1);
    axi_mem.hold_b = 1'b1;
    axi_program(axi_ring_at(8), 64 * 1024, 1'b0, 0);
    traffic = TrafficFull;
    full_count = 3;
    skid_limit = SkidSafeLimit;
    axi_begin(32'h0);
    waited = 0;
    while (axi_mem.outstanding < 12 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(axi_mem.outstanding >= 12, $sformatf("only %0d bursts outstanding before the reset", axi_mem.outstanding));
    $display("reset: %0d bursts outstanding, W valid %0d", axi_mem.outstanding, axi_req.w_valid);
    bursts_at_reset = axi_mem.bursts;
    #3;
    rst_ni = 1'b0;
    monitor_on = 1'b0;
    log_on = 1'b0;
    traffic = TrafficIdle;
    finish_monitor(1'b0, 1'b1);
    repeat (5) @(posedge clk);
    axi_mem.hold_b = 1'b0;
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk);
    expect_reg(RegDrainStatus, 32'h0, '1, "DRAIN_STATUS after reset");
    expect_reg(RegOutstanding, 32'h0, '1, "OUTSTANDING after reset");
    expect_reg(RegWritePtr, 32'h0, '1, "WRITE_PTR after reset");
    expect_reg(RegRingSize, 32'h0, '1, "RING_SIZE after reset");
    expect_reg(RegCtrl, 32'h0, '1, "CTRL after reset");
    repeat (100) @(posedge clk);
    check(axi_mem.bursts == bursts_at_reset && !axi_req.aw_valid && !axi_req.w_valid,
          $sformatf("%0d bursts after the reset with capture off", axi_mem.bursts - bursts_at_reset));

    axi_bus(10, 10, 10, 2, 60);
    axi_program(axi_ring_at(8), 64 * 1024, 1'b0, 0);
    axi_light_traffic();
    axi_begin(32'h0);
    repeat (1200) @(posedge clk);
    axi_end();
    axi_report("after reset");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
  endtask

  // sustained backpressure fills the staging buffer, the packer is held and gaps follow; the decode runs across them
  task automatic run_axi_backpressure();
    logic [31:0] value;
    logic [31:0] hold_clocks;
    bit held_seen;
    int waited;
    axi_bus(0, 0, 0, 2, 40);
    axi_mem.hold_aw = 1'b1;
    axi_mem.hold_w = 1'b1;
    axi_program(axi_ring_at(9), 1024 * 1024, 1'b0, 0);
    traffic = TrafficFull;
    full_count = 4;
    skid_limit = SkidSafeLimit;
    apb_write(RegIrqEnable, 32'h1 << IrqGap);
    axi_begin(32'h0);
    waited = 0;
    while (monitor_lines < StagingLines - LinesPerBlock / 2 && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    repeat (600) @(posedge clk);
    apb_read(RegDrainStatus, value);
    held_seen = value[DrainHeld];
    check(held_seen, $sformatf("DRAIN_STATUS 0x%08h: packer not held with %0d lines staged", value, monitor_lines));
    check(monitor_lines <= StagingLines + LinesPerBlock,
          $sformatf("%0d lines closed with the bus stalled and %0d lines of staging", monitor_lines, StagingLines));
    axi_mem.hold_aw = 1'b0;
    axi_mem.hold_w = 1'b0;
    axi_bus(5, 5, 5, 2, 60);
    axi_light_traffic();
    repeat (3000) @(posedge clk);
    axi_end();
    axi_report("backpressure");
    apb_read(RegHoldClocks, hold_clocks);
    check(hold_clocks > 300, $sformatf("HOLD_CLOCKS %0d after a sustained stall", hold_clocks));
    check(pd_dpi_dec_count(mon_dec, CountGaps) > 0 && pd_dpi_dec_count(mon_dec, CountGapLost) > 0,
          $sformatf("%0d gap records (%0d lost) after the packer was held", pd_dpi_dec_count(mon_dec, CountGaps),
                    pd_dpi_dec_count(mon_dec, CountGapLost)));
    apb_read(RegIrqStatus, value);
    check(value[IrqGap], $sformatf("IRQ_STATUS 0x%08h: gap bit not set", value));
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
    check(pd_dpi_dec_count(axi_dec, CountGapLost) == pd_dpi_dec_count(mon_dec, CountGapLost),
          "memory and monitor count different losses");
    check(pd_dpi_dec_count(axi_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "memory and monitor decode different numbers of commands");
  endtask

  // stop mode: the memory ring fills once and capture ends
  task automatic run_axi_stop_full();
    logic [31:0] value;
    int waited;
    axi_bus(10, 10, 10, 2, 40);
    axi_program(axi_ring_at(10), 16 * 1024, 1'b0, 0);
    apb_write(RegIrqEnable, 32'h1 << IrqDone);
    traffic = TrafficRandom;
    density = 100;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    axi_begin(32'h0);
    waited = 0;
    while (!irq && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    check(irq, "irq_o not raised by capture done when the memory ring filled");
    repeat (200) @(posedge clk);
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);
    axi_wait_idle(20000);
    axi_report("stop");
    apb_read(RegStatus, value);
    check(value[StatusDone] && !value[StatusCapturing], $sformatf("STATUS 0x%08h after the ring filled", value));
    check(axi_mem.acked_bytes == axi_size, $sformatf("%0d bytes acknowledged in a ring of %0d", axi_mem.acked_bytes,
                                                      axi_size));
    expect_reg(RegWritePtr, 32'(AxiLap), '1, "WRITE_PTR after one lap");
    axi_check_pointers();
    axi_read_ring(0, axi_size / 64, 1'b0, 1'b1);
    expect_reg(RegRecords, 32'(pd_dpi_dec_count(axi_dec, CountRecords)), '1, "RECORDS after the ring filled");
  endtask

  // trigger mode freezes the memory ring with the pre-trigger records and sends the tail
  task automatic run_axi_freeze();
    logic [31:0] value;
    longint unsigned depth;
    longint unsigned trig_index;
    longint unsigned trig_line;
    longint unsigned ring_blocks;
    longint unsigned reach;
    longint unsigned oldest;
    longint unsigned kept;
    longint unsigned total;
    longint unsigned first;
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
    depth = 400;
    axi_bus(10, 10, 10, 2, 40);
    axi_program(axi_ring_at(11), 16 * 1024, 1'b0, 0);
    apb_write(RegPretrigDepth, 32'(depth));
    apb_write(RegIrqEnable, 32'h1 << IrqDone);
    traffic = TrafficRandom;
    density = 100;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    axi_begin(32'h0000_0010);
    waited = 0;
    while (axi_mem.acked_bytes < 2 * axi_size + 3000 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(axi_mem.acked_bytes >= 2 * axi_size, "the memory ring did not wrap twice before the trigger");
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
    axi_report("freeze");
    found = 0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindTrigger && found == 0) begin
        found = 1;
        trig_index = index;
        trig_line = line;
      end
    end
    check(found == 1, "no trigger record in the monitored trace");
    apb_read(RegStatus, value);
    check(value[StatusTriggered] && value[StatusFrozen] && value[StatusDone],
          $sformatf("STATUS 0x%08h after the freeze", value));
    expect_reg(RegTrigCount, 32'(trig_index), '1, "TRIG_COUNT");
    axi_check_pointers();
    ring_blocks = axi_size / 4096;
    reach = (ring_blocks < BufferBlocks) ? ring_blocks : BufferBlocks;
    oldest = (trig_line / LinesPerBlock >= reach) ? trig_line / LinesPerBlock - reach + 1 : 0;
    if (trig_index >= depth && trig_index - depth >= longint'(pd_dpi_dec_block_count(mon_dec, oldest))) begin
      kept = longint'(pd_dpi_dec_block_of(mon_dec, trig_index - depth));
    end else begin
      kept = oldest;
    end

    // The packer's output in the freeze clock already belongs to the block
    // after the last one and is dropped, so the monitor can count a closed
    // line there that never reaches the bus. Only the kept blocks are sent.
    total = axi_mem.acked_bytes / 64;
    check(total == LinesPerBlock * (kept + ring_blocks),
          $sformatf("%0d lines acknowledged at the freeze, expected blocks %0d to %0d (trigger in line %0d, record %0d)",
                    total, kept, kept + ring_blocks - 1, trig_line, trig_index));
    check(monitor_lines >= total && monitor_lines + (open_pending ? 1 : 0) > total,
          $sformatf("%0d lines acknowledged at the freeze, the packer closed %0d (open line %s)", total,
                    monitor_lines, open_pending ? "pending" : "none"));
    first = (total > axi_size / 64) ? (total - axi_size / 64 + LinesPerBlock - 1) / LinesPerBlock * LinesPerBlock : 0;
    axi_read_ring(first, total - first, first != 0, 1'b1);
    check(pd_dpi_dec_count(axi_dec, CountTriggers) == 1, "the frozen memory ring lacks the trigger record");
    apb_read(RegDrainStatus, value);
    check(value[DrainClamped] || trig_index - pd_dpi_dec_count(axi_dec, CountFirstCount) >= depth,
          $sformatf("memory ring holds %0d records before the trigger, PRETRIG_DEPTH is %0d and clamped is not set",
                    trig_index - pd_dpi_dec_count(axi_dec, CountFirstCount), depth));
  endtask

  // a build without the drain: the window reads zero and no valid rises
  task automatic run_axi_absent();
    logic [31:0] value;
    bit slverr;
    apb_read(RegFeature0, value);
    check(value[31] == 1'(Cfg.HasAxiDrain), $sformatf("FEATURE0 0x%08h: AXI drain bit", value));
    for (int a = 0; a < 13; a++) begin
      apb_transfer(1'b1, RegDrainCtrl + 16'(4 * a), 32'hFFFF_FFFF, value, slverr);
      check(!slverr, $sformatf("write of 0x%04h answered with PSLVERR", RegDrainCtrl + 16'(4 * a)));
      apb_transfer(1'b0, RegDrainCtrl + 16'(4 * a), '0, value, slverr);
      check(!slverr && value == 32'h0, $sformatf("0x%04h reads 0x%08h (PSLVERR %0d) without the drain",
                                                 RegDrainCtrl + 16'(4 * a), value, slverr));
    end
    axi_light_traffic();
    begin_capture(CtrlAxi);
    expect_reg(RegCtrl, 32'h1, 32'h3F & ~32'h2, "CTRL with axi_mode written in a build without the drain");
    repeat (800) @(posedge clk);
    end_capture();
    check_capture_registers();
    check(axi_mem.bursts == 0 && axi_mem.beats == 0, $sformatf("%0d bursts without the drain", axi_mem.bursts));
    apb_read(RegIrqStatus, value);
    check(!value[IrqDrainError] && !value[IrqRingThreshold], $sformatf("IRQ_STATUS 0x%08h: drain bits set", value));
  endtask

  // The AXI bus is stalled from the capture start, so the staging buffer fills in window 0 and holds the packer.
  // The dump of window 0 then waits past close 1, which is skipped, and the bus is released after it.
  task automatic run_stats_dump_skip();
    hot_dump_t dumps [$];
    margin_report_t margins [$];
    hot_dump_t last_dump;
    bit skipped [];
    int windows;
    int window;
    int fill_records;
    logic [31:0] value;
    logic [31:0] hold_clocks;
    longint unsigned dump_end;
    // long enough for the staging buffer to fill at five commands a clock on each subchannel
    fill_records = (5 * NumSubch < 12) ? 5 * NumSubch : 12;
    window = 1024 * (StagingLines * 64 / (12 * fill_records) / 1024 + 2);
    axi_bus(0, 0, 0, 2, 40);
    axi_mem.hold_aw = 1'b1;
    axi_mem.hold_w = 1'b1;
    axi_program(axi_ring_at(12), 1024 * 1024, 1'b0, 0);
    pd_dpi_dec_codec(axi_dec, int'(codec_on));
    axi_mem.start_ring(axi_base, axi_size, axi_fifo);
    apb_write(RegHoldClocks, 32'h0);
    stats_setup_traffic(2, 20, 400);
    stats_begin(CtrlAxi, window);

    // fill the staging buffer in window 0
    while (monitor_lines < StagingLines - LinesPerBlock / 2 && cycle < stats_start + window - 1024) begin
      @(negedge clk);
      bundle_queue.push_back(stats_fill_bundle());
    end
    repeat (300) begin
      @(negedge clk);
      bundle_queue.push_back(stats_fill_bundle());
    end
    apb_read(RegDrainStatus, value);
    check(value[DrainHeld], $sformatf("DRAIN_STATUS 0x%08h: packer not held with %0d lines closed", value,
                                      monitor_lines));
    check(cycle + 64 < stats_start + window, $sformatf("the staging buffer filled in clock %0d, window 0 closes in %0d",
                                                       cycle, stats_start + window - 1));

    // light ACT traffic from here on, held back at close 1 and released after it
    stats_max_acts = 1;
    fork
      stats_traffic_until(stats_start + 3 * window + 600);
      begin
        stats_wait_close(0, 40);
        stats_read(StatsStatus, value);
        check(value[5], $sformatf("STATS_STATUS 0x%08h: no dump in progress 40 clocks after close 0", value));
        stats_wait_close(1, -40);
        stats_read(StatsStatus, value);
        check(value[5], $sformatf("STATS_STATUS 0x%08h: the dump of window 0 ended before close 1 with the bus stalled",
                                  value));
        stats_expect(StatsDumpSkips, 32'h0, "DUMP_SKIPS before close 1");
        apb_read(RegDrainStatus, value);
        check(value[DrainHeld], $sformatf("DRAIN_STATUS 0x%08h: packer not held before close 1", value));
        stats_wait_close(1, 30);
        stats_expect(StatsDumpSkips, 32'h1, "DUMP_SKIPS after close 1");
        stats_expect(StatsWindowCount, 32'h2, "WINDOW_COUNT after close 1");
        axi_mem.hold_aw = 1'b0;
        axi_mem.hold_w = 1'b0;
        // the dump of window 0 must end before close 2, or that close is skipped too
        do begin
          repeat (16) @(posedge clk);
          stats_read(StatsStatus, value);
        end while (value[5] && cycle < stats_start + 3 * window - 64);
        dump_end = cycle;
        check(!value[5], $sformatf("STATS_STATUS 0x%08h: the dump of window 0 still in progress just before close 2",
                                   value));
        $display("statistics: bus released in clock %0d, dump of window 0 over by clock %0d, close 2 in clock %0d",
                 stats_start + 2 * window + 30, dump_end, stats_start + 3 * window - 1);
      end
    join
    windows = int'(stats_closes(cycle));
    check(windows == 3, $sformatf("%0d windows closed, the test expects 3", windows));
    // stop the windows, so that the report registers keep the last traced dump
    ctrl_value &= ~(32'h1 << CtrlStats);
    apb_write(RegCtrl, ctrl_value);
    stats_log_on = 1'b0;
    stats_expect(StatsWindowCount, 32'(windows), "WINDOW_COUNT");
    stats_expect(StatsDumpSkips, 32'h1, "DUMP_SKIPS");
    stats_expect(StatsHotrowBusy, 32'h0, "HOTROW_BUSY");
    axi_end();
    axi_report("statistics");
    apb_read(RegHoldClocks, hold_clocks);
    check(hold_clocks > 32'(window), $sformatf("HOLD_CLOCKS %0d, the bus was stalled through window 1 of %0d clocks",
                                               hold_clocks, window));
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    // every ACT at the tap reached the record lanes
    for (int s = 0; s < NumSubch; s++) begin
      check(pd_dpi_dec_count(mon_dec, CountSkidLost0 + s) == 0,
            $sformatf("subchannel %0d: %0d commands lost in the skid buffer at five commands a clock", s,
                      pd_dpi_dec_count(mon_dec, CountSkidLost0 + s)));
    end
    stats_collect(dumps, margins);
    check(margins.size() == 0, "margin top-k records without a freeze");
    // close 0 finds no dump, close 1 finds the held dump of window 0, close 2 finds it over
    skipped = new[windows];
    foreach (skipped[w]) skipped[w] = (w == 1);
    stats_check_dumps(dumps, windows, skipped, last_dump);
    stats_check_hotrow_model(windows, skipped);
    check(dumps.size() == 2, $sformatf("%0d dumps in the trace, expected windows 0 and 2", dumps.size()));
    begin
      hot_entry_t expected [][$];
      bit inexact [][NumSubch];
      longint unsigned refused [NumSubch];
      stats_model_windows(stats_best_arrival, windows, expected, refused, inexact);
      for (int s = 0; s < NumSubch; s++) begin
        check(refused[s] == 0, $sformatf("subchannel %0d: the queue model refused %0d ACTs at two a clock", s,
                                         refused[s]));
      end
    end
    if (dumps.size() > 0) stats_check_hotrow_registers(last_dump);
  endtask
