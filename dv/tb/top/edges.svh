  // Edges of the time base and of capture: the offset around a load (software triggers and TIME_OFFSET
  // reads placed clock by clock), a restart of capture right after a freeze under backlog, a software stop
  // under overload of every subchannel, and a refresh run that is open when its skid buffer overflows.

  // the clock whose ending edge completed the last APB transfer, as seen by a process of the edge
  longint unsigned edge_apb_done;

  always @(posedge clk) begin
    if (rst_ni && apb_req.psel && apb_req.penable && apb_rsp.pready) edge_apb_done = cycle;
  end

  // waits until clock c is running (returns just after the edge that starts it)
  task automatic wait_clock(input longint unsigned c);
    #1;
    while (cycle < c) begin
      @(posedge clk);
      #1;
    end
  endtask

  // One APB transfer whose first access clock is first_access: its setup phase is driven in the clock before.
  // A write completes in its first access clock and a read one clock later (Registers), which is checked.
  task automatic apb_placed(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                            input longint unsigned first_access, output logic [31:0] rdata);
    int waits;
    while (apb_busy) @(posedge clk);
    apb_busy = 1'b1;
    #1;
    check(cycle + 1 < first_access, $sformatf("APB access placed at clock %0d, reached in clock %0d", first_access,
                                              cycle));
    wait_clock(first_access - 1);
    apb_req.paddr <= address;
    apb_req.pwrite <= write;
    apb_req.pwdata <= wdata;
    apb_req.pstrb <= 4'hF;
    apb_req.pprot <= 3'b000;
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
      waits++;
      if (waits > 1000) break;
    end
    rdata = apb_rsp.prdata;
    check(!apb_rsp.pslverr, $sformatf("placed APB access to 0x%04h answered with PSLVERR", address));
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
    #1;
    apb_done_cycle = edge_apb_done;
    check(edge_apb_done == first_access + (write ? 0 : 1),
          $sformatf("placed APB %s of 0x%04h with first access clock %0d completed in clock %0d",
                    write ? "write" : "read", address, first_access, edge_apb_done));
    apb_busy = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------------------
  // The time offset around a load (Time, Order, Registers). A load in clock L stamps clock L and later in the
  // new base. A software trigger whose access clock is A has internal time 8A and the timestamp 8A plus the
  // offset that stamps clock A, so it is in the new base for A >= L. A TIME_OFFSET read whose first access
  // clock is A returns the old offset for A <= L and the new one for A >= L + 1. For each placement of A
  // (L - 1, L, L + 1, L + 2) a load is made with a software trigger, a TIME_OFFSET_LO read or a
  // TIME_OFFSET_HI read at that placement, while every phase of every subchannel issues from clock L - 3 to
  // L + 4. The trigger records are checked against the timestamps of the commands of their clock and their
  // place between phase 0 and phase 1 of that clock, and the reads against the two offsets.

  localparam int LoadBusyBefore = 3;
  localparam int LoadBusyAfter = 4;

  typedef struct {
    int placement;
    int what;                 // 0 software trigger, 1 TIME_OFFSET_LO read, 2 TIME_OFFSET_HI read
    longint unsigned load_clock;
    longint unsigned access;
    longint unsigned old_offset;
    longint unsigned new_offset;
    longint unsigned expected_ts;
  } load_edge_t;

  task automatic run_time_offset_load();
    load_edge_t cases [$];
    longint unsigned cmd_index [longint unsigned];
    longint unsigned trig_ts [$];
    longint unsigned trig_index [$];
    int placements [4];
    int k;
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    int failures;
    placements = '{-1, 0, 1, 2};
    traffic = TrafficIdle;
    skid_limit = 0;
    pd_dpi_dec_keep(mon_dec, 1);
    begin_capture(32'h0);
    k = 0;
    for (int what = 0; what < 3; what++) begin
      foreach (placements[i]) begin
        load_edge_t c;
        logic [31:0] value;
        longint unsigned start;
        longint unsigned delta;
        wait_clock(cycle + 1);
        start = cycle;
        c.placement = placements[i];
        c.what = what;
        c.load_clock = start + 8;
        c.access = c.load_clock + longint'(placements[i]);
        c.old_offset = offset;
        // the new base is ahead by an amount that changes both words of the offset
        delta = 64'h0000_0123_4000_0000 + longint'(k) * 64'h0000_0001_0001_1008;
        if (k % 2 == 1) delta = -delta;
        c.new_offset = (c.old_offset + delta) & TsMask;
        c.expected_ts = (8 * c.access + ((c.access >= c.load_clock) ? c.new_offset : c.old_offset)) & TsMask;
        // every phase of every subchannel from L - 3 to L + 4; the first bundle is the tap of clock start + 1
        for (longint unsigned t = start + 1; t <= c.load_clock + LoadBusyAfter; t++) begin
          bundle_t bundle;
          bundle = '0;
          if (t + LoadBusyBefore >= c.load_clock) begin
            for (int s = 0; s < NumSubch; s++) begin
              for (int p = 0; p < 8; p++) begin
                bundle[s][p] = refresh_slot(CmdPrePb, (p + s) % int'(Cfg.NumRanks), p % int'(Cfg.NumBankGroups),
                                            (p / 2) % int'(Cfg.NumBanksPerGroup));
              end
            end
          end
          bundle_queue.push_back(bundle);
        end
        fork
          begin
            wait_clock(c.load_clock - 1);
            load_value = (8 * c.load_clock + c.new_offset) & TsMask;
            load_request = 1'b1;
          end
          begin
            if (what == 0) begin
              apb_placed(1'b1, RegSwTrigger, 32'h1, c.access, value);
              pd_dpi_sb_trigger(sb, 8 * c.access, c.expected_ts, 0);
            end else begin
              apb_placed(1'b0, (what == 1) ? RegTimeOffsetLo : RegTimeOffsetHi, '0, c.access, value);
            end
          end
        join
        wait_clock(c.load_clock + LoadBusyAfter + 2);
        check(offset == c.new_offset, $sformatf("placement %0d: testbench offset 0x%0h after the load, expected 0x%0h",
                                                c.placement, offset, c.new_offset));
        if (what > 0) begin
          longint unsigned want;
          want = (c.access >= c.load_clock + 1) ? c.new_offset : c.old_offset;
          want = (what == 1) ? (want & 64'hFFFF_FFFF) : (want >> 32);
          $display("load in clock %0d, TIME_OFFSET_%s read with first access clock L%s%0d: 0x%08h, expected 0x%08h (%s offset)",
                   c.load_clock, (what == 1) ? "LO" : "HI", (c.placement < 0) ? "-" : "+",
                   (c.placement < 0) ? -c.placement : c.placement, value, 32'(want),
                   (c.access >= c.load_clock + 1) ? "new" : "old");
          check(value == 32'(want),
                $sformatf("TIME_OFFSET_%s read with first access clock L%s%0d (load in clock %0d) returns 0x%08h, expected the %s offset's 0x%08h (old 0x%0h, new 0x%0h)",
                          (what == 1) ? "LO" : "HI", (c.placement < 0) ? "-" : "+",
                          (c.placement < 0) ? -c.placement : c.placement, c.load_clock, value,
                          (c.access >= c.load_clock + 1) ? "new" : "old", 32'(want), c.old_offset, c.new_offset));
        end
        cases.push_back(c);
        k++;
        repeat (30) @(posedge clk);
      end
    end
    check_time_offset();
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0,
          $sformatf("%0d gap records: the traffic around the loads lost commands", pd_dpi_dec_count(mon_dec, CountGaps)));
    check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == longint'(cases.size()),
          $sformatf("%0d time-load records, expected %0d", pd_dpi_dec_count(mon_dec, CountTimeLoads), cases.size()));

    // commands by subchannel and timestamp, and the software trigger records in trace order
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindCommand) cmd_index[(ts << 3) | longint'(subch)] = index;
      if (kind == KindTrigger && field_a[7:0] == 0) begin
        trig_ts.push_back(ts);
        trig_index.push_back(index);
      end
    end
    check(trig_ts.size() == 4, $sformatf("%0d software trigger records decoded, expected 4", trig_ts.size()));
    failures = 0;
    foreach (cases[i]) begin
      load_edge_t c;
      longint unsigned clock_ts;
      bit found;
      int t;
      c = cases[i];
      if (c.what != 0) continue;
      t = c.placement + 1;
      // the commands of the access clock as the testbench stamped them: phase 0 is the trigger's time
      clock_ts = c.expected_ts;
      found = cmd_index.exists((clock_ts << 3) | 0) && cmd_index.exists(((clock_ts + 1) << 3) | 0);
      check(found, $sformatf("placement L%s%0d: no decoded command of subchannel 0 at 0x%0h and 0x%0h (phases 0 and 1 of clock %0d)",
                             (c.placement < 0) ? "-" : "+", (c.placement < 0) ? -c.placement : c.placement, clock_ts,
                             clock_ts + 1, c.access));
      if (t >= trig_ts.size()) continue;
      $display("load in clock %0d, software trigger in clock L%s%0d: record at 0x%0h, expected 0x%0h (%s base), phase 0 of that clock at 0x%0h",
               c.load_clock, (c.placement < 0) ? "-" : "+", (c.placement < 0) ? -c.placement : c.placement,
               trig_ts[t], c.expected_ts, (c.access >= c.load_clock) ? "new" : "old", clock_ts);
      if (trig_ts[t] != c.expected_ts) failures++;
      check(trig_ts[t] == c.expected_ts,
            $sformatf("software trigger with access clock L%s%0d (load in clock %0d): timestamp 0x%0h, expected 0x%0h in the %s base (8 * %0d plus offset 0x%0h); the old base would give 0x%0h, the new 0x%0h",
                      (c.placement < 0) ? "-" : "+", (c.placement < 0) ? -c.placement : c.placement, c.load_clock,
                      trig_ts[t], c.expected_ts, (c.access >= c.load_clock) ? "new" : "old", c.access,
                      (c.access >= c.load_clock) ? c.new_offset : c.old_offset,
                      (8 * c.access + c.old_offset) & TsMask, (8 * c.access + c.new_offset) & TsMask));
      if (found) begin
        // after every command of phase 0 of the clock and before those of phase 1
        for (int s = 0; s < NumSubch; s++) begin
          if (cmd_index.exists((clock_ts << 3) | longint'(s))) begin
            check(cmd_index[(clock_ts << 3) | longint'(s)] < trig_index[t],
                  $sformatf("placement L%s%0d: the software trigger (record %0d) precedes phase 0 of subchannel %0d (record %0d)",
                            (c.placement < 0) ? "-" : "+", (c.placement < 0) ? -c.placement : c.placement,
                            trig_index[t], s, cmd_index[(clock_ts << 3) | longint'(s)]));
          end
          if (cmd_index.exists(((clock_ts + 1) << 3) | longint'(s))) begin
            check(cmd_index[((clock_ts + 1) << 3) | longint'(s)] > trig_index[t],
                  $sformatf("placement L%s%0d: the software trigger (record %0d) follows phase 1 of subchannel %0d (record %0d)",
                            (c.placement < 0) ? "-" : "+", (c.placement < 0) ? -c.placement : c.placement,
                            trig_index[t], s, cmd_index[((clock_ts + 1) << 3) | longint'(s)]));
          end
        end
      end
    end
    $display("time offset around a load: %0d of 4 software triggers in the wrong base", failures);
  endtask
