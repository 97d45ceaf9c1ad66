  // trigger sequencer against its model

  import "DPI-C" function chandle pd_dpi_trig_new(input int num_states, input int num_comparators);
  import "DPI-C" function void pd_dpi_trig_reset(input chandle trig);
  import "DPI-C" function int pd_dpi_trig_write(input chandle trig, input int offset, input int value);
  import "DPI-C" function int pd_dpi_trig_read(input chandle trig, input int offset);
  import "DPI-C" function void pd_dpi_trig_step_begin(input chandle trig, input longint unsigned step,
                                                      input int trig_in, input longint unsigned slot_itime,
                                                      input longint unsigned slot_ts);
  import "DPI-C" function void pd_dpi_trig_command(input chandle trig, input int subch, input int cmd,
                                                   input int ap, input int rank, input int bg, input int bank,
                                                   input int addr, input longint unsigned itime,
                                                   input longint unsigned ts, input longint unsigned violations);
  import "DPI-C" function void pd_dpi_trig_step_end(input chandle trig);
  import "DPI-C" function int pd_dpi_trig_fired(input chandle trig);
  import "DPI-C" function int pd_dpi_trig_record(input chandle trig, output int source, output int state,
                                                 output int branch, output int target, output int where,
                                                 output longint unsigned ts);
  import "DPI-C" function longint unsigned pd_dpi_trig_record_key(input chandle trig);
  import "DPI-C" function int pd_dpi_trig_state(input chandle trig);

  localparam logic [15:0] TrigBase = 16'h1000;
  localparam int SeqCtrl = 'h000;
  localparam int SeqStatus = 'h004;
  localparam int SeqFires = 'h008;
  localparam int SeqRecordsLost = 'h00C;
  localparam int ViolSel0 = 'h010;
  localparam int Cross0 = 'h030;
  localparam int CounterCfg0 = 'h040;
  localparam int CounterThreshold0 = 'h050;
  localparam int Counter0 = 'h060;
  localparam int Comparator0 = 'h100;
  localparam int State0 = 'h800;
  localparam int CondComparator = 'h1;
  localparam int CondViolation = 'h2;
  localparam int CondCross = 'h10;
  localparam int CondCounter = 'h80;
  localparam int CondExternal = 'h400;
  localparam int ActionFire = 'h10;
  localparam int ActionRecord = 'h20;
  // With the skid buffers empty a step holds the commands of the tap clock two before it. A fire in step n
  // raises trig_o at the edge that ends clock n + 8, so the testbench, which reads trig_o at each edge before
  // the design updates it, sees it high at the edge that ends clock n + 9.
  localparam int StepLag = 2;
  localparam int TrigOutLag = 9;
  localparam int TrigOutSpec = StepLag + TrigOutLag - 1;

  typedef struct {
    int source;
    int state;
    int branch;
    int target;
    int where;
    longint unsigned ts;
    longint unsigned key_ts;
    longint unsigned tap_clock;
  } trig_rec_t;

  chandle trig_model;
  bit trig_check_on;
  longint unsigned trig_arm_step;
  longint unsigned trig_disarm_step;
  longint unsigned trig_tap_clock [longint unsigned];
  bit trig_expect_out [longint unsigned];
  trig_rec_t trig_expected [$];
  longint unsigned trig_violations [longint unsigned];
  longint unsigned trig_fired_steps;
  longint unsigned trig_out_clocks;
  int trig_latency_max;
  int trig_latency_min;
  int trig_out_errors;

  // the tap of clock c forms step c + 2, processed at the edge that ends clock c + 2 so that an arming write of
  // clock c + 1 is already known
  typedef struct {
    bit valid;
    bit trig_in;
    longint unsigned offset;
    bundle_t tap;
  } pending_step_t;
  pending_step_t trig_pending [StepLag + 1];

  // commands still in the skid buffers, oldest first
  typedef struct {
    pd_slot_t slot;
    longint unsigned itime;
    longint unsigned ts;
  } trig_held_t;
  trig_held_t trig_held [NumSubch][$];
  longint unsigned trig_late_records;

  always @(posedge clk) begin
    if (!rst_ni) begin
      for (int i = 0; i <= StepLag; i++) trig_pending[i].valid = 1'b0;
      for (int s = 0; s < NumSubch; s++) trig_held[s].delete();
    end else if (trig_model != null) begin
      pending_step_t now;
      now.valid = 1'b1;
      now.trig_in = trig_in;
      now.offset = offset;
      now.tap = tap;
      for (int i = StepLag; i > 0; i--) trig_pending[i] = trig_pending[i-1];
      trig_pending[0] = now;
      if (cycle == trig_arm_step) void'(pd_dpi_trig_write(trig_model, SeqCtrl, 1));
      if (cycle == trig_disarm_step) void'(pd_dpi_trig_write(trig_model, SeqCtrl, 0));
      if (trig_pending[StepLag].valid && cycle >= StepLag) begin
        trig_step(cycle, cycle - StepLag, trig_pending[StepLag]);
      end
      // trig_o against the model
      if (trig_check_on) begin
        bit expect_out;
        expect_out = trig_expect_out.exists(cycle);
        if (trig_out) trig_out_clocks++;
        if (trig_out !== expect_out) begin
          trig_out_errors++;
          check(1'b0, $sformatf("trig_o %b in clock %0d, model %b", trig_out, cycle, expect_out));
        end
        // latency from the edge that sampled the slot to the edge at which trig_o rose
        if (trig_out && trig_tap_clock.exists(cycle)) begin
          int latency;
          latency = int'(cycle - 1 - trig_tap_clock[cycle]);
          if (latency > trig_latency_max) trig_latency_max = latency;
          if (latency < trig_latency_min) trig_latency_min = latency;
        end
      end
    end
  end

  function automatic void trig_step(longint unsigned step, longint unsigned tap_clock, pending_step_t pending);
    longint unsigned slot_itime;
    int source;
    int state;
    int branch;
    int target;
    int where;
    longint unsigned ts;
    int lanes [NumSubch];
    bit blocked;
    slot_itime = 8 * tap_clock + 7;
    pd_dpi_trig_step_begin(trig_model, step, int'(pending.trig_in), slot_itime, (slot_itime + pending.offset) & TsMask);
    for (int s = 0; s < NumSubch; s++) begin
      lanes[s] = int'(pd_pkg::NumLanes);
      for (int p = 0; p < 8; p++) begin
        if (pending.tap[s][p].valid) begin
          trig_held_t held;
          held.slot = pending.tap[s][p];
          held.itime = 8 * tap_clock + longint'(p);
          held.ts = (held.itime + pending.offset) & TsMask;
          trig_held[s].push_back(held);
        end
      end
    end
    // Release in step: the oldest tap clock first, five lanes a subchannel, and no later tap clock while a
    // subchannel still holds the earlier one.
    blocked = 1'b0;
    while (!blocked) begin
      longint unsigned oldest;
      bit any;
      any = 1'b0;
      oldest = '1;
      for (int s = 0; s < NumSubch; s++) begin
        if (trig_held[s].size() > 0 && trig_held[s][0].itime / 8 < oldest) begin
          oldest = trig_held[s][0].itime / 8;
          any = 1'b1;
        end
      end
      if (!any) break;
      for (int s = 0; s < NumSubch; s++) begin
        while (trig_held[s].size() > 0 && trig_held[s][0].itime / 8 == oldest && lanes[s] > 0) begin
          trig_held_t held;
          longint unsigned violations;
          held = trig_held[s].pop_front();
          lanes[s]--;
          if (oldest != tap_clock) trig_late_records++;
          violations = trig_violations.exists(8 * held.itime + s) ? trig_violations[8*held.itime+s] : 0;
          pd_dpi_trig_command(trig_model, s, int'(held.slot.cmd), int'(held.slot.ap), int'(held.slot.rank),
                              int'(held.slot.bg), int'(held.slot.bank), int'(held.slot.addr), held.itime, held.ts,
                              violations);
        end
        if (trig_held[s].size() > 0 && trig_held[s][0].itime / 8 == oldest) blocked = 1'b1;
      end
    end
    pd_dpi_trig_step_end(trig_model);
    if (pd_dpi_trig_fired(trig_model) != 0) begin
      trig_fired_steps++;
      trig_expect_out[step + TrigOutLag] = 1'b1;
      trig_tap_clock[step + TrigOutLag] = tap_clock;
    end
    if (pd_dpi_trig_record(trig_model, source, state, branch, target, where, ts) != 0) begin
      trig_expected.push_back('{source: source, state: state, branch: branch, target: target, where: where,
                                ts: ts, key_ts: (pd_dpi_trig_record_key(trig_model) + pending.offset) & TsMask,
                                tap_clock: tap_clock});
    end
  endfunction

  // The timing model gives the sequencer's model the checker's violation events of random traffic. Each
  // event is filed under its later command.
  int trig_tm = -1;
  longint unsigned trig_viol_events;
  longint unsigned trig_multi_viol_clocks;

  always @(posedge clk) begin
    if (rst_ni && trig_tm >= 0) trig_tm_clock();
  end

  // one tap clock into a timing model, every subchannel released to its end
  function automatic void tm_feed_clock(input int tm, input longint unsigned base);
    pd_checker_model_pkg::pdtm_clock_begin(tm);
    for (int s = 0; s < NumSubch; s++) begin
      int lane;
      lane = 0;
      for (int p = 0; p < 8; p++) begin
        int row_known;
        int row;
        longint unsigned itime;
        if (!tap[s][p].valid) continue;
        itime = base + longint'(p);
        void'(pd_checker_model_pkg::pdtm_command(tm, s, lane, int'(tap[s][p].cmd), int'(tap[s][p].ap),
                                                 int'(tap[s][p].rank), int'(tap[s][p].bg), int'(tap[s][p].bank),
                                                 int'(tap[s][p].addr), longint'(itime),
                                                 longint'((itime + offset) & TsMask), row_known, row));
        lane++;
      end
    end
    for (int s = 0; s < NumSubch; s++) pd_checker_model_pkg::pdtm_released(tm, s, longint'(base + 8));
    pd_checker_model_pkg::pdtm_clock_end(tm);
  endfunction

  function automatic void trig_tm_clock();
    longint unsigned base;
    int per_subch [NumSubch];
    base = 8 * cycle;
    for (int s = 0; s < NumSubch; s++) per_subch[s] = 0;
    tm_feed_clock(trig_tm, base);
    for (int i = 0; i < pd_checker_model_pkg::pdtm_event_count(trig_tm); i++) begin
      int subch;
      int lane;
      int rule;
      longint others;
      int rank;
      int group;
      int bank;
      int first_cmd;
      int second_cmd;
      longint first_itime;
      longint second_itime;
      longint first_ts;
      longint second_ts;
      int straddle;
      int measured;
      int programmed;
      longint unsigned key;
      pd_checker_model_pkg::pdtm_event(trig_tm, i, subch, lane, rule, others, rank, group, bank, first_cmd,
                                       second_cmd, first_itime, second_itime, first_ts, second_ts, straddle,
                                       measured, programmed);
      if (second_cmd == 0) continue;
      key = 8 * longint'(second_itime) + longint'(subch);
      trig_violations[key] = (trig_violations.exists(key) ? trig_violations[key] : 64'h0) | (64'h1 << rule) |
                             64'(others);
      per_subch[subch]++;
      trig_viol_events++;
    end
    for (int s = 0; s < NumSubch; s++) begin
      if (per_subch[s] > 1) trig_multi_viol_clocks++;
    end
  endfunction

  task automatic trig_write(input int offset, input int value);
    apb_write(TrigBase + 16'(offset), 32'(value));
    void'(pd_dpi_trig_write(trig_model, offset, value));
  endtask

  task automatic trig_arm();
    apb_write(TrigBase + 16'(SeqCtrl), 32'h1);
    trig_arm_step = apb_done_cycle + 1;
    $display("sequencer armed by the write that ends clock %0d", apb_done_cycle);
  endtask

  // steps from the clock after the write are not taken
  task automatic trig_disarm();
    apb_write(TrigBase + 16'(SeqCtrl), 32'h0);
    trig_disarm_step = apb_done_cycle + 1;
    repeat (2) @(posedge clk);
  endtask

  // comparator on command code, rank (or -1 for any) and subchannel (or -1 for any)
  task automatic trig_comparator(input int index, input int cmd, input int rank, input int subch);
    int base;
    base = Comparator0 + 32 * index;
    trig_write(base + 'h0, 'h1F | ((rank >= 0) ? ('hF << 9) : 0));
    trig_write(base + 'hC, cmd | ((rank >= 0) ? (rank << 9) : 0));
    trig_write(base + 'h18, (subch >= 0) ? subch : 'h8);
  endtask

  task automatic trig_branch(input int state, input int which, input int select, input int cond, input int count,
                             input int action);
    int base;
    base = State0 + 64 * state + 16 * which;
    trig_write(base + 'h0, select);
    trig_write(base + 'h4, cond);
    trig_write(base + 'h8, count);
    trig_write(base + 'hC, action);
  endtask

  task automatic trig_timeout(input int state, input int steps, input int action);
    trig_write(State0 + 64 * state + 'h20, steps);
    trig_write(State0 + 64 * state + 'h24, action);
  endtask

  // clears every sequencer register the tests use, in the design and in the model
  task automatic trig_program_clear();
    for (int s = 0; s < int'(Cfg.TrigStates); s++) begin
      for (int w = 0; w < 10; w++) trig_write(State0 + 64 * s + 4 * w, 0);
    end
    for (int c = 0; c < 8 && c < int'(Cfg.TrigComparators); c++) begin
      for (int w = 0; w < 7; w++) trig_write(Comparator0 + 32 * c + 4 * w, 0);
    end
    for (int k = 0; k < 4; k++) begin
      trig_write(CounterCfg0 + 4 * k, 0);
      trig_write(CounterThreshold0 + 4 * k, 0);
      trig_write(Cross0 + 4 * k, 0);
      trig_write(ViolSel0 + 8 * k, 0);
      trig_write(ViolSel0 + 8 * k + 4, 0);
    end
  endtask

  task automatic trig_begin();
    if (trig_model == null) trig_model = pd_dpi_trig_new(int'(Cfg.TrigStates), int'(Cfg.TrigComparators));
    trig_expected.delete();
    trig_expect_out.delete();
    trig_tap_clock.delete();
    trig_violations.delete();
    trig_arm_step = 64'hFFFF_FFFF_FFFF_FFFF;
    trig_disarm_step = 64'hFFFF_FFFF_FFFF_FFFF;
    trig_latency_max = 0;
    trig_latency_min = 1000;
    trig_fired_steps = 0;
    trig_out_clocks = 0;
    trig_check_on = 1'b1;
  endtask

  // one sequencer record of the trace against the model's next
  task automatic trig_match_record(input longint unsigned field_a, input longint unsigned ts, inout int matched);
    trig_rec_t expect_rec;
    if (trig_expected.size() == 0) begin
      check(1'b0, $sformatf("trigger record source %0d state %0d branch %0d ts 0x%0h not in the model",
                            field_a[7:0], field_a[15:8], field_a[23:16], ts));
      return;
    end
    expect_rec = trig_expected.pop_front();
    check(field_a[7:0] == 8'(expect_rec.source) && field_a[15:8] == 8'(expect_rec.state) &&
            field_a[23:16] == 8'(expect_rec.branch) && field_a[31:24] == 8'(expect_rec.target) &&
            field_a[39:32] == 8'(expect_rec.where) && ts == expect_rec.ts,
          $sformatf("trigger record: source %0d state %0d branch %0d target %0d where 0x%0h ts 0x%0h, model %0d %0d %0d %0d 0x%0h 0x%0h (tap clock %0d)",
                    field_a[7:0], field_a[15:8], field_a[23:16], field_a[31:24], field_a[39:32], ts,
                    expect_rec.source, expect_rec.state, expect_rec.branch, expect_rec.target, expect_rec.where,
                    expect_rec.ts, expect_rec.tap_clock));
    matched++;
  endtask

  // With trig_order_check set, commands and sequencer records must follow each other in the order of the
  // commands' timestamps and the timestamps of the records' model keys. That holds only while no time load
  // moves the offset.
  bit trig_order_check;
  int trig_order_errors;

  task automatic trig_check_order(input int kind, input longint unsigned ts, inout longint unsigned last_ts,
                                  inout bit seen);
    longint unsigned place;
    place = ts;
    if (kind == KindTrigger) begin
      if (trig_expected.size() == 0) return;
      place = trig_expected[0].key_ts;
    end
    if (seen && ((place - last_ts) & TsMask) > (TsMask >> 1)) begin
      trig_order_errors++;
      check(1'b0, $sformatf("%s at 0x%0h follows a record at 0x%0h", (kind == KindTrigger) ? "trigger record" :
                            "command", place, last_ts));
    end
    last_ts = place;
    seen = 1'b1;
  endtask

  // sequencer records of the monitored trace against the model's, in order
  task automatic trig_compare_records();
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    longint unsigned last_ts;
    bit seen;
    int matched;
    matched = 0;
    seen = 1'b0;
    trig_order_errors = 0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (trig_order_check && (kind == KindCommand || kind == KindTrigger && field_a[7:0] != 0)) begin
        trig_check_order(kind, ts, last_ts, seen);
      end
      if (kind == KindTrigger && field_a[7:0] != 0) trig_match_record(field_a, ts, matched);
    end
    check(trig_expected.size() == 0, $sformatf("%0d trigger records of the model missing from the trace",
                                               trig_expected.size()));
    $display("sequencer: %0d steps fired, %0d trig_o clocks, %0d trigger records matched", trig_fired_steps,
             trig_out_clocks, matched);
  endtask

  // A timeout can fire in any armed step, so the sequencer is disarmed and the steps in flight are let out
  // before its state and counts are compared with the model's.
  task automatic trig_finish();
    logic [31:0] value;
    quiet(20);
    trig_disarm();
    repeat (10) @(posedge clk);
    trig_check_on = 1'b0;
    apb_read(TrigBase + 16'(SeqStatus), value);
    check(value[3:0] == 4'(pd_dpi_trig_state(trig_model)),
          $sformatf("SEQ_STATUS state %0d, model %0d", value[3:0], pd_dpi_trig_state(trig_model)));
    expect_reg(TrigBase + 16'(SeqFires), 32'(pd_dpi_trig_read(trig_model, SeqFires)), '1, "SEQ_FIRES");
    expect_reg(TrigBase + 16'(SeqRecordsLost), 32'(pd_dpi_trig_read(trig_model, SeqRecordsLost)), '1,
               "SEQ_RECORDS_LOST");
    for (int k = 0; k < 4; k++) begin
      expect_reg(TrigBase + 16'(Counter0 + 4 * k), 32'(pd_dpi_trig_read(trig_model, Counter0 + 4 * k)), '1,
                 $sformatf("COUNTER%0d", k));
    end
  endtask

  // one bundle of subchannel commands at given phases
  function automatic bundle_t trig_bundle(int subch0_cmd, int subch0_phase, int subch1_cmd, int subch1_phase);
    bundle_t bundle;
    bundle = '0;
    if (subch0_cmd != 0) begin
      bundle[0][subch0_phase] = make_slot(subch0_cmd);
      bundle[0][subch0_phase].rank = '0;
    end
    if (subch1_cmd != 0 && NumSubch > 1) begin
      bundle[NumSubch-1][subch1_phase] = make_slot(subch1_cmd);
      bundle[NumSubch-1][subch1_phase].rank = '0;
    end
    return bundle;
  endfunction

  // the bundle is sampled in the clock after the next one, its tap clock is then cycle + 1
  task automatic trig_send(input bundle_t bundle, input int gap);
    @(negedge clk);
    bundle_queue.push_back(bundle);
    repeat (gap) bundle_queue.push_back('0);
    while (bundle_queue.size() > 0) @(posedge clk);
  endtask

  // Four ACTs to bank 0 of bank groups 0 to 3 in one clock and a RD with auto-precharge to each in the next, so
  // that with only tRCD checked one subchannel has four violations in one clock. With lead set the reads move
  // to the odd phases behind a PREpb of rank 1, which breaks no rule, so the violating records take lanes 1 to 4
  // while their events are the first four of the clock. The checker must be on with tRCD above 16 CK and only
  // RCD enabled.
  task automatic trig_rcd_burst(input int subch, input bit lead, input int gap);
    bundle_t acts;
    bundle_t reads;
    longint unsigned tap_clock;
    int phase;
    acts = '0;
    reads = '0;
    for (int g = 0; g < 4; g++) begin
      phase = 2 * g + int'(lead);
      acts[subch][2*g] = make_slot(CmdAct);
      acts[subch][2*g].rank = '0;
      acts[subch][2*g].bg = pd_bg_t'(g);
      acts[subch][2*g].bank = '0;
      reads[subch][phase] = make_slot(CmdRd);
      reads[subch][phase].rank = '0;
      reads[subch][phase].bg = pd_bg_t'(g);
      reads[subch][phase].bank = '0;
      reads[subch][phase].ap = 1'b1;
    end
    if (lead && Cfg.NumRanks > 1) begin
      reads[subch][0] = make_slot(CmdPrePb);
      reads[subch][0].rank = pd_rank_t'(1);
    end
    @(negedge clk);
    // the reads, the second bundle, are sampled at the edge that ends clock cycle + 2
    tap_clock = cycle + 2;
    for (int g = 0; g < 4; g++) begin
      trig_violations[8 * (8 * tap_clock + 2 * g + int'(lead)) + subch] = 64'h1 << RuleRcd;
    end
    bundle_queue.push_back(acts);
    bundle_queue.push_back(reads);
    repeat (gap) bundle_queue.push_back('0);
    while (bundle_queue.size() > 0) @(posedge clk);
  endtask

  // Five tRAS violations in one clock on one subchannel: ACTs to five banks over two clocks and a PREpb to each
  // at phases 0 to 4 of the next. The checker must be on with tRAS above 24 CK and only RAS among the rules that
  // these commands can break.
  task automatic trig_ras_burst(input int subch, input int gap);
    bundle_t first;
    bundle_t second;
    bundle_t pres;
    longint unsigned tap_clock;
    first = '0;
    second = '0;
    pres = '0;
    for (int b = 0; b < 5; b++) begin
      pd_slot_t act;
      act = make_slot(CmdAct);
      act.rank = '0;
      act.bg = pd_bg_t'(b % 4);
      act.bank = pd_bank_t'((b < 4) ? 2 : 3);
      if (b < 4) first[subch][2*b] = act;
      else second[subch][0] = act;
      pres[subch][b] = act;
      pres[subch][b].cmd = pd_cmd_e'(CmdPrePb);
      pres[subch][b].addr = '0;
    end
    @(negedge clk);
    tap_clock = cycle + 3;
    for (int b = 0; b < 5; b++) trig_violations[8 * (8 * tap_clock + b) + subch] = 64'h1 << R_RAS;
    bundle_queue.push_back(first);
    bundle_queue.push_back(second);
    bundle_queue.push_back(pres);
    repeat (gap) bundle_queue.push_back('0);
    while (bundle_queue.size() > 0) @(posedge clk);
  endtask

  // directed cases, each armed from state 0 on an idle tap
  task automatic run_trig_directed();
    bundle_t bundle;
    traffic = TrafficIdle;
    trig_begin();
    apb_write(RegTiming0 + 16'(4 * TimingRcd), 32'd40);
    apb_write(RegRuleEnableLo, 32'h1 << RuleRcd);
    apb_write(RegRuleEnableHi, 32'h0);
    begin_capture(32'h1 << CtrlChecker);

    // two steps in one clock on one subchannel: PREpb at phase 0 then ACT at phase 4
    trig_program_clear();
    trig_comparator(0, CmdPrePb, 0, -1);
    trig_comparator(1, CmdAct, 0, -1);
    trig_branch(0, 0, 1 << 0, CondComparator, 0, 1);
    trig_branch(1, 0, 1 << 1, CondComparator, 0, ActionFire | 2);
    trig_arm();
    bundle = trig_bundle(CmdPrePb, 0, 0, 0);
    bundle[0][4] = make_slot(CmdAct);
    bundle[0][4].rank = '0;
    trig_send(bundle, 12);
    trig_disarm();

    // across subchannels in one clock: PREpb on the last subchannel, ACT on subchannel 0 a phase later
    trig_arm();
    trig_send(trig_bundle(CmdAct, 3, CmdPrePb, 2), 12);
    trig_disarm();

    // occurrence count of three reached by ACTs on several lanes of one clock, both branches true at once
    trig_program_clear();
    trig_comparator(2, CmdAct, -1, -1);
    trig_branch(0, 0, 1 << 2, CondComparator, 3, ActionFire | 5);
    trig_branch(0, 1, 1 << 2, CondComparator, 3, ActionFire | 6);
    trig_arm();
    bundle = '0;
    for (int p = 0; p < 8; p += 2) begin
      bundle[0][p] = make_slot(CmdAct);
    end
    trig_send(bundle, 12);
    trig_disarm();

    // timeouts at their exact count, from arming and from a state entered by a record
    trig_program_clear();
    trig_comparator(0, CmdPrePb, -1, -1);
    trig_branch(0, 0, 1, CondComparator, 0, 1);
    trig_timeout(0, 23, ActionFire | 2);
    trig_timeout(1, 9, ActionFire | ActionRecord | 3);
    trig_timeout(3, 1, ActionRecord | 4);
    trig_arm();
    repeat (40) @(posedge clk);
    trig_disarm();
    trig_arm();
    trig_send(trig_bundle(CmdPrePb, 7, 0, 0), 30);
    trig_disarm();

    // counter threshold: a clock counter started by a record, fired by a clock condition
    trig_program_clear();
    trig_comparator(0, CmdAct, -1, -1);
    trig_write(CounterCfg0, 'h100);
    trig_write(CounterThreshold0, 6);
    trig_write(CounterCfg0 + 4, 0);
    trig_write(CounterThreshold0 + 4, 3);
    trig_branch(0, 0, 1, CondComparator, 0, ('h3 << 8) | 1);
    trig_branch(1, 0, 0, CondCounter | (0 << 8), 0, ActionFire | 2);
    trig_branch(2, 0, 0, CondCounter | (1 << 8), 0, ActionFire | 0);
    trig_arm();
    trig_send(trig_bundle(CmdAct, 1, 0, 0), 15);
    for (int i = 0; i < 4; i++) trig_send(trig_bundle(CmdAct, 2 * i, CmdAct, 1), 2);
    repeat (20) @(posedge clk);
    trig_disarm();

    // arming edge: an ACT in every clock, and the first armed step fires on the ACT of its tap clock
    trig_program_clear();
    trig_comparator(0, CmdAct, -1, -1);
    trig_branch(0, 0, 1, CondComparator, 0, ActionFire | 1);
    @(negedge clk);
    for (int i = 0; i < 24; i++) bundle_queue.push_back(trig_bundle(CmdAct, 3, 0, 0));
    trig_arm();
    while (bundle_queue.size() > 0) @(posedge clk);
    repeat (12) @(posedge clk);
    trig_disarm();

    // the same with a second ACT on the last phase slot of the last subchannel
    @(negedge clk);
    for (int i = 0; i < 24; i++) bundle_queue.push_back(trig_bundle(CmdAct, 0, CmdAct, 7));
    trig_arm();
    while (bundle_queue.size() > 0) @(posedge clk);
    repeat (12) @(posedge clk);
    trig_disarm();

    // and with full steps, PREpb at phases 0 to 4 on subchannel 0 and on the last subchannel
    trig_program_clear();
    trig_comparator(0, CmdPrePb, -1, -1);
    trig_branch(0, 0, 1, CondComparator, 0, ActionFire | 1);
    bundle = '0;
    for (int p = 0; p < 5; p++) begin
      bundle[0][p] = make_slot(CmdPrePb);
      bundle[NumSubch-1][p] = make_slot(CmdPrePb);
    end
    @(negedge clk);
    for (int i = 0; i < 24; i++) bundle_queue.push_back(bundle);
    trig_arm();
    while (bundle_queue.size() > 0) @(posedge clk);
    repeat (12) @(posedge clk);
    trig_disarm();

    // and with the arming step of a top_trig_ring_wrap run, whose last record, a WR, is its only one at phase 7
    trig_program_clear();
    trig_write(Comparator0 + 'h4, 7 << 15);
    trig_write(Comparator0 + 'h10, int'((7 + offset) % 8) << 15);
    trig_write(Comparator0 + 'h18, 'h8);
    trig_branch(0, 0, 1, CondComparator, 0, ActionFire | 1);
    bundle = '0;
    bundle[0][0] = make_slot(CmdRefAb);
    bundle[0][1] = make_slot(CmdPde);
    bundle[0][2] = make_slot(CmdAct);
    bundle[0][5] = make_slot(CmdWr);
    bundle[NumSubch-1][1] = make_slot(CmdPde);
    bundle[NumSubch-1][2] = make_slot(CmdPrePb);
    bundle[NumSubch-1][3] = make_slot(CmdMrr);
    bundle[NumSubch-1][5] = make_slot(CmdMrr);
    bundle[NumSubch-1][7] = make_slot(CmdWr);
    @(negedge clk);
    for (int i = 0; i < 24; i++) bundle_queue.push_back(bundle);
    trig_arm();
    while (bundle_queue.size() > 0) @(posedge clk);
    repeat (12) @(posedge clk);
    trig_disarm();

    // the counter factor of the first armed steps sees zero, not the count from before the arming
    trig_program_clear();
    trig_write(CounterCfg0, 'h100);
    trig_write(CounterThreshold0, 5);
    trig_branch(0, 0, 0, CondExternal, 0, 'h100);
    trig_arm();
    trig_in <= 1'b1;
    @(posedge clk);
    trig_in <= 1'b0;
    repeat (20) @(posedge clk);
    trig_disarm();
    trig_branch(0, 0, 0, CondCounter | (0 << 8), 0, ActionFire | 0);
    trig_arm();
    repeat (12) @(posedge clk);
    trig_disarm();

    // trig_i as a clock condition
    trig_program_clear();
    trig_branch(0, 0, 0, CondExternal, 2, ActionFire | 0);
    trig_arm();
    repeat (5) @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      trig_in <= (i % 2 == 0);
      @(posedge clk);
    end
    trig_in <= 1'b0;
    repeat (20) @(posedge clk);
    trig_disarm();

    // Four tRCD violations in one clock on one subchannel. The third fires and the fourth takes a recording
    // branch in the same step, whose record is lost. On the last subchannel the first violation records and
    // the fourth fires, so the fire's record is written and the other lost.
    trig_program_clear();
    trig_comparator(0, CmdRd, -1, -1);
    trig_write(ViolSel0 + 8, 1 << RuleRcd);
    trig_branch(0, 0, 1, CondComparator | CondViolation | (1 << 2), 3, ActionFire | 1);
    trig_branch(1, 0, 0, CondViolation | (1 << 2), 0, ActionRecord | 2);
    trig_branch(2, 0, 0, CondViolation | (1 << 2), 0, ActionRecord | 0);
    trig_arm();
    trig_rcd_burst(0, 1'b0, 12);
    check(pd_dpi_trig_state(trig_model) == 2, $sformatf("model in state %0d after the first burst, expected 2",
                                                         pd_dpi_trig_state(trig_model)));
    trig_rcd_burst(NumSubch - 1, 1'b1, 12);
    check(pd_dpi_trig_state(trig_model) == 1, $sformatf("model in state %0d after the second burst, expected 1",
                                                         pd_dpi_trig_state(trig_model)));
    check(pd_dpi_trig_read(trig_model, SeqRecordsLost) >= 2, "the violation bursts lost no trigger record");

    trig_finish();
    apb_write(RegRuleEnableLo, 32'hFFFF_FFFF);
    apb_write(RegRuleEnableHi, 32'h0000_07FF);
    end_capture();
    trig_compare_records();
    check(trig_fired_steps >= 8, $sformatf("directed cases fired in only %0d steps", trig_fired_steps));
  endtask

  // trigger-out latency from the slot of the firing command, and from a violating command
  task automatic run_trig_latency();
    traffic = TrafficIdle;
    trig_begin();
    begin_capture(32'h4);
    trig_program_clear();
    trig_comparator(0, CmdMrw, -1, -1);
    trig_branch(0, 0, 1, CondComparator, 0, ActionFire | 0);
    trig_arm();
    for (int p = 0; p < 8; p++) trig_send(trig_bundle(CmdMrw, p, 0, 0), 14);
    trig_disarm();
    $display("trigger-out latency, comparator condition: %0d to %0d clocks from the edge that sampled the slot to the rise of trig_o (target 10)",
             trig_latency_min, trig_latency_max);
    check(trig_latency_min == TrigOutSpec && trig_latency_max == TrigOutSpec,
          $sformatf("trigger-out latency %0d to %0d clocks, specified %0d", trig_latency_min, trig_latency_max,
                    TrigOutSpec));
    check(trig_latency_max <= 10, $sformatf("trigger-out latency %0d clocks, target 10", trig_latency_max));

    // a tRCD violation as the condition: ACT then RD to the same bank 4 CK later, only RCD checked
    trig_latency_max = 0;
    trig_latency_min = 1000;
    apb_write(RegTiming0, 32'd40);
    apb_write(RegRuleEnableLo, 32'h0008_0000);
    apb_write(RegRuleEnableHi, 32'h0);
    trig_program_clear();
    trig_write(ViolSel0 + 8 * 2, 1 << 19);
    trig_branch(0, 0, 0, CondViolation | (2 << 2), 0, ActionFire | 0);
    trig_arm();
    for (int i = 0; i < 4; i++) begin
      bundle_t bundle;
      longint unsigned tap_clock;
      bundle = '0;
      bundle[0][1] = make_slot(CmdAct);
      bundle[0][5] = make_slot(CmdRd);
      bundle[0][5].rank = bundle[0][1].rank;
      bundle[0][5].bg = bundle[0][1].bg;
      bundle[0][5].bank = bundle[0][1].bank;
      bundle[0][5].ap = 1'b1;
      @(negedge clk);
      tap_clock = cycle + 2;
      trig_violations[8 * (8 * tap_clock + 5) + 0] = 64'h1 << 19;
      trig_send(bundle, 20);
    end
    // four violations in one clock on one subchannel fire four times in one step
    trig_rcd_burst(0, 1'b0, 20);
    trig_rcd_burst(NumSubch - 1, 1'b1, 20);
    trig_disarm();

    // five tRAS violations in one clock, on each subchannel in turn
    apb_write(RegTiming0 + 16'(4 * T_RAS), 32'd40);
    apb_write(RegRuleEnableLo, (32'h1 << RuleRcd) | (32'h1 << R_RAS));
    trig_write(ViolSel0 + 8 * 2, (1 << 19) | (1 << R_RAS));
    trig_arm();
    trig_ras_burst(0, 20);
    trig_ras_burst(NumSubch - 1, 20);
    trig_finish();
    $display("trigger-out latency, violation condition: %0d to %0d clocks from the edge that sampled the slot to the rise of trig_o (target 10)",
             trig_latency_min, trig_latency_max);
    check(trig_latency_min == TrigOutSpec && trig_latency_max == TrigOutSpec,
          $sformatf("violation-condition trigger latency %0d to %0d clocks, specified %0d", trig_latency_min,
                    trig_latency_max, TrigOutSpec));
    check(trig_latency_max <= 10, $sformatf("violation-condition trigger latency %0d clocks, target 10",
                                            trig_latency_max));
    apb_write(RegRuleEnableLo, 32'hFFFF_FFFF);
    apb_write(RegRuleEnableHi, 32'h0000_07FF);
    end_capture();
    trig_compare_records();
  endtask

  // random sequencer programs on random traffic
  // comparator on up to three random bits of one field of the raw record, with the command code or without
  task automatic trig_comparator_field(input int index);
    logic [95:0] mask;
    logic [95:0] match;
    int low;
    int width;
    int base;
    case ($urandom_range(7))
      0: begin
        low = 5;
        width = 1;
      end
      1: begin
        low = 6;
        width = 3;
      end
      2: begin
        low = 9;
        width = 4;
      end
      3: begin
        low = 13;
        width = 3;
      end
      4: begin
        low = 16;
        width = 2;
      end
      5: begin
        low = 18;
        width = 6;
      end
      6: begin
        low = 36;
        width = 6;
      end
      default: begin
        low = 47;
        width = 6;
      end
    endcase
    mask = '0;
    for (int i = 0; i < 3; i++) mask[low+$urandom_range(width-1)] = 1'b1;
    match = {$urandom, $urandom, $urandom} & mask;
    if ($urandom_range(1) == 0) begin
      mask[4:0] = '1;
      match[4:0] = 5'($urandom_range(CmdPdx, CmdAct));
    end
    base = Comparator0 + 32 * index;
    for (int w = 0; w < 3; w++) begin
      trig_write(base + 4 * w, int'(mask[32*w+:32]));
      trig_write(base + 'hC + 4 * w, int'(match[32*w+:32]));
    end
    trig_write(base + 'h18, ($urandom_range(3) == 0) ? $urandom_range(NumSubch - 1) : 'h8);
  endtask

  // +trig_states=N programs N states (4 unless given), +trig_wide_targets draws targets from 0 to 15, so that
  // a build of fewer than 16 states meets targets beyond its last state, and +trig_fields puts the comparators
  // on random fields
  task automatic run_trig_random();
    int programs;
    int states;
    int comparators;
    int targets;
    bit fields;
    longint unsigned rules;
    pd_timing_t timing;
    traffic = TrafficRandom;
    density = 180;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    trig_begin();
    if (!$value$plusargs("trig_states=%d", states)) states = 4;
    if (states > int'(Cfg.TrigStates)) states = int'(Cfg.TrigStates);
    comparators = (int'(Cfg.TrigComparators) < 6) ? int'(Cfg.TrigComparators) : 6;
    targets = $test$plusargs("trig_wide_targets") ? 15 : states - 1;
    fields = $test$plusargs("trig_fields");
    $display("sequencer: random programs of %0d states and %0d comparators, targets 0 to %0d", states, comparators,
             targets);

    // the checker on with five timing rules, mirrored by the timing model
    rules = (64'h1 << R_RCD) | (64'h1 << R_RP) | (64'h1 << R_RRD_S) | (64'h1 << R_CCD_L) | (64'h1 << R_FAW);
    trig_viol_events = 0;
    trig_multi_viol_clocks = 0;
    if (Cfg.HasChecker) begin
      timing = team_timing();
      program_timing(timing);
      apb_write(RegRuleEnableLo, rules[31:0]);
      apb_write(RegRuleEnableHi, rules[63:32]);
      trig_tm = pd_checker_model_pkg::pdtm_new(NumSubch, int'(Cfg.NumRanks), int'(Cfg.NumBankGroups),
                                               int'(Cfg.NumBanksPerGroup), TsWidth);
      for (int n = 0; n < NumTimingRegs; n++) pd_checker_model_pkg::pdtm_set_timing(trig_tm, n, int'(timing[n]));
      pd_checker_model_pkg::pdtm_set_rule_enable(trig_tm, longint'(rules));
      pd_checker_model_pkg::pdtm_set_enable(trig_tm, 0);
      begin_capture(32'h1 << CtrlChecker);
      pd_checker_model_pkg::pdtm_set_enable(trig_tm, 1);
    end else begin
      begin_capture(32'h0);
    end
    // programs that seldom fire are followed by more, up to four times as many
    programs = (NumSubch > 2) ? 3 : 6;
    for (int round = 0; round < programs || (trig_fired_steps <= 10 && round < 4 * programs); round++) begin
      traffic = TrafficIdle;
      repeat (QuietClocks) @(posedge clk);
      trig_program_clear();
      for (int c = 0; c < comparators; c++) begin
        if (fields) begin
          trig_comparator_field(c);
        end else begin
          trig_comparator(c, $urandom_range(CmdPdx, CmdAct), ($urandom_range(2) == 0) ? -1 : 0,
                          ($urandom_range(3) == 0) ? $urandom_range(NumSubch - 1) : -1);
        end
      end
      for (int k = 0; k < 4; k++) begin
        trig_write(CounterCfg0 + 4 * k, $urandom_range(comparators - 1) | ($urandom_range(1) << 8));
        trig_write(CounterThreshold0 + 4 * k, $urandom_range(20, 1));
        trig_write(Cross0 + 4 * k, $urandom_range(comparators - 1) | ($urandom_range(comparators - 1) << 8));
        trig_write(ViolSel0 + 8 * k, int'(rules[31:0] & 32'($urandom)));
        trig_write(ViolSel0 + 8 * k + 4, int'(rules[63:32] & 32'($urandom)));
      end
      for (int s = 0; s < states; s++) begin
        for (int b = 0; b < 2; b++) begin
          int cond;
          case ($urandom_range(7))
            0, 1: cond = CondComparator;
            2: cond = CondCross | ($urandom_range(3) << 5);
            3: cond = CondCounter | ($urandom_range(3) << 8);
            4: cond = CondComparator | CondCounter | ($urandom_range(3) << 8);
            5: cond = CondViolation | ($urandom_range(3) << 2);
            6: cond = CondComparator | CondViolation | ($urandom_range(3) << 2);
            default: cond = CondExternal;
          endcase
          trig_branch(s, b, $urandom_range(63, 1), cond, $urandom_range(4),
                      $urandom_range(targets) | (($urandom_range(2) == 0) ? ActionFire : 0) |
                        (($urandom_range(2) == 0) ? ActionRecord : 0) | ($urandom_range(15) << 8) |
                        ($urandom_range(15) << 12) | ($urandom_range(3) == 0 ? ($urandom_range(15) << 16) : 0));
        end
        trig_timeout(s, ($urandom_range(1) == 0) ? 0 : $urandom_range(60, 3), $urandom_range(targets) | ActionFire);
      end
      trig_arm();
      traffic = TrafficRandom;
      for (int i = 0; i < 300; i++) begin
        trig_in <= ($urandom_range(9) == 0);
        @(posedge clk);
      end
      trig_in <= 1'b0;
      traffic = TrafficIdle;
      repeat (12) @(posedge clk);
      trig_finish();
      trig_check_on = 1'b1;
    end
    trig_check_on = 1'b0;
    end_capture();
    trig_compare_records();
    check(trig_fired_steps > 10, $sformatf("random programs fired in only %0d steps", trig_fired_steps));
    // With 16 ranks the random traffic seldom breaks a rule, so only the builds of two ranks or fewer must
    // make a clock with two violations of one subchannel.
    if (Cfg.HasChecker) begin
      $display("sequencer: %0d violation events, %0d subchannel clocks with two or more", trig_viol_events,
               trig_multi_viol_clocks);
      check(trig_viol_events > 0, "no violation event in the run");
      if (Cfg.NumRanks <= 2) check(trig_multi_viol_clocks > 0, "no clock had two violations on one subchannel");
    end
  endtask

  // Trigger mode with the ring wrapping, triggered by a sequencer fire on a command at phase 7. The comparator
  // matches the low three bits of the timestamp, which are phase 7 in the current time base.
  task automatic run_trig_ring_wrap();
    longint unsigned first_seq;
    longint unsigned first_count;
    longint unsigned trig_index;
    longint unsigned trig_line;
    longint unsigned depth;
    longint unsigned oldest_at_trigger;
    longint unsigned target_block;
    logic [31:0] value;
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
    trig_rec_t expect_rec;
    logic [31:0] sync_words [6];
    int arm_lines;
    // +arm_lines and +pretrig_depth give the test's earlier form (900 and 1500), armed later in the ring
    if (!$value$plusargs("arm_lines=%d", arm_lines)) arm_lines = 200;
    if (!$value$plusargs("pretrig_depth=%d", depth)) depth = 12000;
    traffic = TrafficRandom;
    density = 500;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    trig_begin();
    trig_program_clear();
    trig_write(Comparator0 + 'h4, 7 << 15);
    trig_write(Comparator0 + 'h10, int'((7 + offset) % 8) << 15);
    trig_write(Comparator0 + 'h18, 'h8);
    trig_branch(0, 0, 1, CondComparator, 0, ActionFire | 1);
    apb_write(RegPretrigDepth, 32'(depth));
    apb_write(RegIrqEnable, 32'h0000_0002);
    begin_capture(32'h1 << CtrlMode);
    while (monitor_lines < longint'(BufferLines + arm_lines)) @(posedge clk);
    apb_read(RegStatus, value);
    check(value[StatusWrapped] && !value[StatusTriggered], $sformatf("STATUS 0x%08h before arming", value));
    trig_arm();
    waited = 0;
    while (!irq && waited < 8 * BufferLines) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    traffic = TrafficIdle;
    drain();
    trig_finish();
    finish_monitor(1'b0, 1'b1);
    check(trig_expected.size() == 1, $sformatf("the model wrote %0d trigger records, expected one",
                                               trig_expected.size()));
    expect_rec = trig_expected.pop_front();
    check(expect_rec.where != 'h80 && ((expect_rec.ts - offset) & 7) == 7,
          $sformatf("model fired at where 0x%0h ts 0x%0h, not on a command at phase 7", expect_rec.where,
                    expect_rec.ts));

    // the sequencer's record as the packer wrote it
    found = 0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindTrigger) begin
        found++;
        if (found == 1) begin
          trig_index = index;
          trig_line = line;
          check(field_a[7:0] == 8'(expect_rec.source) && field_a[15:8] == 8'(expect_rec.state) &&
                  field_a[23:16] == 8'(expect_rec.branch) && field_a[31:24] == 8'(expect_rec.target) &&
                  field_a[39:32] == 8'(expect_rec.where) && ts == expect_rec.ts,
                $sformatf("trigger record: source %0d state %0d branch %0d target %0d where 0x%0h ts 0x%0h, model %0d %0d %0d %0d 0x%0h 0x%0h",
                          field_a[7:0], field_a[15:8], field_a[23:16], field_a[31:24], field_a[39:32], ts,
                          expect_rec.source, expect_rec.state, expect_rec.branch, expect_rec.target,
                          expect_rec.where, expect_rec.ts));
        end
      end
    end
    check(found == 1, $sformatf("%0d trigger records in the monitored trace, expected one", found));
    check(irq, "irq_o not raised by capture done after the trigger");
    apb_read(RegStatus, value);
    check(value[StatusTriggered] && value[StatusFrozen] && value[StatusDone] && !value[StatusCapturing],
          $sformatf("STATUS 0x%08h after the freeze", value));
    check_freeze(trig_index, trig_line, depth, oldest_at_trigger, target_block);
    // The sync record of the oldest block gives its sequence number and the records before it. The whole
    // readout is left to top_trigger, because 4,096 lines over APB would take most of this test's run.
    apb_read(RegOldestLine, value);
    apb_write(RegReadLine, value);
    for (int w = 0; w < 6; w++) begin
      apb_read(RegLineData0 + 16'(4 * w), sync_words[w]);
    end
    check(sync_words[0][7:0] == 8'h11, $sformatf("oldest block starts with byte 0x%02h, not a sync record",
                                                 sync_words[0][7:0]));
    first_seq = longint'(sync_words[1]);
    first_count = {sync_words[5], sync_words[4]};
    check(first_seq == target_block, $sformatf("frozen buffer starts at block %0d, expected %0d", first_seq,
                                               target_block));
    check(first_count == pd_dpi_dec_block_count(mon_dec, target_block),
          $sformatf("sync record of block %0d counts %0d records before it, the monitored trace %0d", target_block,
                    first_count, pd_dpi_dec_block_count(mon_dec, target_block)));
    check(first_count <= trig_index && (trig_index - first_count >= depth || target_block == oldest_at_trigger),
          $sformatf("frozen buffer holds %0d records before the trigger, PRETRIG_DEPTH is %0d",
                    trig_index - first_count, depth));
    check(trig_line / LinesPerBlock >= target_block && trig_line / LinesPerBlock < target_block + BufferBlocks,
          $sformatf("trigger line %0d is outside the frozen buffer from block %0d", trig_line, target_block));
    $display("sequencer trigger in a wrapped ring: record %0d at line %0d, %0d records kept before it (PRETRIG_DEPTH %0d)",
             trig_index, trig_line, trig_index - first_count, depth);
    apb_write(RegIrqStatus, 32'h0000_0003);
    trig_fire_discarded("while the ring is frozen");
  endtask

  // reset in mid-sequence leaves the sequencer disarmed in state 0 with trig_o low
  task automatic run_trig_reset();
    logic [31:0] value;
    traffic = TrafficIdle;
    trig_begin();
    trig_program_clear();
    trig_comparator(0, CmdAct, -1, -1);
    trig_branch(0, 0, 1, CondComparator, 0, 1);
    trig_branch(1, 0, 1, CondComparator, 2, ActionFire | 0);
    trig_arm();
    trig_send(trig_bundle(CmdAct, 0, 0, 0), 6);
    check(pd_dpi_trig_state(trig_model) == 1, "model not in state 1 before the reset");
    #3;
    rst_ni = 1'b0;
    trig_in = 1'b1;
    trig_check_on = 1'b0;
    repeat (4) @(posedge clk);
    pd_dpi_trig_reset(trig_model);
    trig_expect_out.delete();
    rst_ni <= 1'b1;
    @(posedge clk);
    trig_check_on = 1'b1;
    for (int i = 0; i < 4; i++) trig_send(trig_bundle(CmdAct, 2 * i, 0, 0), 3);
    trig_in <= 1'b0;
    repeat (12) @(posedge clk);
    apb_read(TrigBase + 16'(SeqStatus), value);
    check(value[4:0] == 5'h0, $sformatf("SEQ_STATUS 0x%08h after reset, expected disarmed in state 0", value));
    expect_reg(TrigBase + 16'(State0 + 'hC), 32'h0, '1, "B0_ACTION of state 0 after reset");
    check(trig_out_clocks == 0, "trig_o high after reset with the sequencer disarmed");

    // trig_i of the reset and of the first clocks after it does not reach the first armed steps
    trig_program_clear();
    trig_branch(0, 0, 0, CondExternal, 0, ActionFire | 1);
    trig_arm();
    repeat (20) @(posedge clk);
    trig_finish();
    check(trig_out_clocks == 0, "trig_o high after arming with trig_i low since the reset");
  endtask

  // a model record of the branch taken in the step
  function automatic bit trig_expected_at(int branch, longint unsigned step);
    foreach (trig_expected[i]) begin
      if (trig_expected[i].branch == branch && trig_expected[i].tap_clock + StepLag == step) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Trigger records of the monitored trace. Sequencer records are checked against the model in order, and the
  // first trigger of the capture (source 0 or 1) against TRIG_COUNT and TRIG_LINE read before the stop. With
  // sw_ts given, the software record of that timestamp must be followed at once by the sequencer's record of
  // the same timestamp.
  task automatic trig_scan_records(input logic [31:0] trig_count, input logic [31:0] trig_line, input bit sw_check,
                                   input longint unsigned sw_ts);
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    bit first_seen;
    bit after_sw;
    bit sw_seen;
    bit pair_seen;
    int matched;
    first_seen = 1'b0;
    after_sw = 1'b0;
    sw_seen = 1'b0;
    pair_seen = 1'b0;
    matched = 0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (after_sw) begin
        pair_seen = kind == KindTrigger && field_a[7:0] == 1 && ts == sw_ts;
        after_sw = 1'b0;
      end
      if (kind != KindTrigger) continue;
      if (!first_seen && field_a[7:0] != 2) begin
        first_seen = 1'b1;
        check(trig_count == 32'(index) && trig_line == 32'(line % BufferLines),
              $sformatf("TRIG_COUNT %0d and TRIG_LINE %0d, first trigger record (source %0d) is record %0d in line %0d",
                        trig_count, trig_line, field_a[7:0], index, line % BufferLines));
      end
      if (field_a[7:0] == 0) begin
        if (sw_check && ts == sw_ts) begin
          sw_seen = 1'b1;
          after_sw = 1'b1;
        end
      end else begin
        trig_match_record(field_a, ts, matched);
      end
    end
    check(first_seen, "no trigger record of source 0 or 1 in the monitored trace");
    check(trig_expected.size() == 0, $sformatf("%0d trigger records of the model missing from the trace",
                                               trig_expected.size()));
    if (sw_check) begin
      check(sw_seen, $sformatf("no software trigger record with ts 0x%0h", sw_ts));
      check(pair_seen, "the software trigger record is not followed by the sequencer record of the same time");
    end
    $display("sequencer: %0d steps fired, %0d trig_o clocks, %0d trigger records matched", trig_fired_steps,
             trig_out_clocks, matched);
  endtask

  // Sequencer fires on ACTs while the buffer takes no record. trig_o and SEQ_FIRES follow the model, and the
  // buffer's counts and trigger registers and the packer's lines do not move.
  task automatic trig_fire_discarded(input string why);
    logic [31:0] earlier [4];
    logic [31:0] later [4];
    logic [15:0] address [4];
    longint unsigned stray_before;
    longint unsigned fires;
    address = '{RegRecords, RegTrigCount, RegTrigLine, RegStatus};
    for (int i = 0; i < 4; i++) apb_read(address[i], earlier[i]);
    stray_before = stray_lines;
    fires = trig_fired_steps;
    trig_check_on = 1'b1;
    trig_program_clear();
    trig_comparator(0, CmdAct, -1, -1);
    trig_branch(0, 0, 1, CondComparator, 0, ActionFire | 0);
    trig_arm();
    for (int i = 0; i < 3; i++) trig_send(trig_bundle(CmdAct, 2 * i, 0, 0), 2);
    trig_finish();
    check(trig_fired_steps == fires + 3, $sformatf("the model fired in %0d steps %s, expected 3",
                                                  trig_fired_steps - fires, why));
    for (int i = 0; i < 4; i++) begin
      apb_read(address[i], later[i]);
      check(later[i] == earlier[i], $sformatf("register 0x%04h reads 0x%08h after sequencer fires %s, 0x%08h before",
                                             address[i], later[i], why, earlier[i]));
    end
    check(stray_lines == stray_before, $sformatf("%0d lines left the packer after sequencer fires %s",
                                                 stray_lines - stray_before, why));
    // their records are discarded by the trace path
    trig_expected.delete();
  endtask

  // cases where two events meet, each armed from state 0 on an idle tap
  task automatic run_trig_meeting();
    localparam int SwCount = 4;
    localparam int Timeout = 6;
    logic [31:0] value;
    logic [31:0] trig_count;
    logic [31:0] trig_line;
    longint unsigned sw_cycle;
    longint unsigned sw_ts;
    longint unsigned fire_step;
    traffic = TrafficIdle;
    trig_begin();
    begin_capture(32'h0);

    // A software trigger in the access phase of clock c and a sequencer fire on the ACT at phase 0 of tap
    // clock c have the same internal time. The fourth ACT after arming falls in that tap clock when the
    // software write follows the arming write at once. State 1 fires again on every third ACT.
    trig_program_clear();
    trig_comparator(0, CmdAct, -1, -1);
    trig_branch(0, 0, 1, CondComparator, SwCount, ActionFire | 1);
    trig_branch(1, 0, 1, CondComparator, 3, ActionFire | 1);
    @(negedge clk);
    for (int i = 0; i < 30; i++) bundle_queue.push_back(trig_bundle(CmdAct, 0, 0, 0));
    repeat (4) @(posedge clk);
    trig_arm();
    apb_write(RegSwTrigger, 32'h1);
    sw_cycle = apb_done_cycle;
    sw_ts = (8 * sw_cycle + offset) & TsMask;
    pd_dpi_sb_trigger(sb, 8 * sw_cycle, sw_ts, 0);
    while (bundle_queue.size() > 0) @(posedge clk);
    repeat (12) @(posedge clk);
    trig_disarm();
    check(trig_expected.size() >= 2 && trig_expected[0].source == 1 && trig_expected[0].ts == sw_ts,
          $sformatf("the model's first fire is not at the software trigger's time 0x%0h", sw_ts));

    // programming while armed: the writes are ignored, a second arming write changes nothing, and SEQ_FIRES
    // clears
    trig_program_clear();
    trig_comparator(0, CmdAct, -1, -1);
    trig_branch(0, 0, 1, CondComparator, 3, ActionFire | 0);
    trig_arm();
    trig_write(State0 + 'h8, 1);
    trig_write(Comparator0 + 'hC, CmdPrePb);
    trig_write(CounterThreshold0, 7);
    repeat (4) @(posedge clk);
    expect_reg(TrigBase + 16'(SeqStatus), 32'(pd_dpi_trig_read(trig_model, SeqStatus)), 32'h3F,
               "SEQ_STATUS after writes while armed");
    expect_reg(TrigBase + 16'(SeqStatus), 32'h30, 32'h30, "SEQ_STATUS armed and ignored");
    expect_reg(TrigBase + 16'(State0 + 'h8), 32'h3, '1, "B0_COUNT written while armed");
    expect_reg(TrigBase + 16'(Comparator0 + 'hC), 32'(CmdAct), '1, "MATCH0 written while armed");
    expect_reg(TrigBase + 16'(CounterThreshold0), 32'h0, '1, "COUNTER_THRESHOLD0 written while armed");
    trig_send(trig_bundle(CmdAct, 1, 0, 0), 2);
    trig_send(trig_bundle(CmdAct, 6, 0, 0), 2);
    trig_write(SeqCtrl, 1);
    trig_send(trig_bundle(CmdAct, 3, 0, 0), 12);
    check(pd_dpi_trig_read(trig_model, SeqFires) > 0, "the model did not fire on the third ACT");
    trig_write(SeqFires, 0);
    expect_reg(TrigBase + 16'(SeqFires), 32'h0, '1, "SEQ_FIRES cleared while armed");
    trig_disarm();
    expect_reg(TrigBase + 16'(SeqStatus), 32'h20, 32'h30, "SEQ_STATUS after the disarm");
    trig_arm();
    repeat (4) @(posedge clk);
    expect_reg(TrigBase + 16'(SeqStatus), 32'h10, 32'h30, "SEQ_STATUS after arming again");
    trig_disarm();

    trig_finish();
    drain();
    apb_read(RegTrigCount, trig_count);
    apb_read(RegTrigLine, trig_line);
    end_capture();
    trig_scan_records(trig_count, trig_line, 1'b1, sw_ts);

    // A branch and the timeout in one step. The branch counts ACTs of every clock, or clock slots with trig_i
    // high, from before arming, so that count n is reached in armed step n. At count Timeout the branch is
    // taken in the step that brings the timeout to its length.
    trig_begin();
    begin_capture(32'h0);
    for (int variant = 0; variant < 2; variant++) begin
      for (int count = Timeout - 1; count <= Timeout + 1; count++) begin
        trig_program_clear();
        trig_comparator(0, CmdAct, -1, -1);
        if (variant == 0) trig_branch(0, 0, 1, CondComparator, count, ActionRecord | 1);
        else trig_branch(0, 0, 0, CondExternal, count, ActionRecord | 1);
        trig_timeout(0, Timeout, ActionFire | 2);
        @(negedge clk);
        if (variant == 0) begin
          for (int i = 0; i < Timeout + 24; i++) bundle_queue.push_back(trig_bundle(CmdAct, 5, 0, 0));
        end else begin
          trig_in <= 1'b1;
        end
        repeat (4) @(posedge clk);
        trig_arm();
        fire_step = trig_arm_step + longint'(Timeout) - 1;
        repeat (Timeout + 8) @(posedge clk);
        trig_in <= 1'b0;
        while (bundle_queue.size() > 0) @(posedge clk);
        trig_disarm();
        if (count < Timeout) begin
          check(trig_expected_at(0, fire_step - 1), $sformatf("model took no branch in step %0d", fire_step - 1));
        end else if (count == Timeout) begin
          check(trig_expected_at(0, fire_step) && !trig_expected_at(2, fire_step),
                $sformatf("model did not take the branch in place of the timeout in step %0d", fire_step));
        end else begin
          check(trig_expected_at(2, fire_step), $sformatf("model took no timeout in step %0d", fire_step));
        end
      end
    end

    // a target beyond the build's states enters state 0 with the actions as written
    if (Cfg.TrigStates < 16) begin
      trig_program_clear();
      trig_comparator(0, CmdAct, -1, -1);
      trig_comparator(1, CmdPrePb, -1, -1);
      trig_branch(0, 0, 1, CondComparator, 0, ActionFire | 1);
      trig_branch(1, 0, 2, CondComparator, 0, ActionFire | 15);
      trig_timeout(1, 9, ActionRecord | (int'(Cfg.TrigStates) + 1));
      trig_arm();
      trig_send(trig_bundle(CmdAct, 2, 0, 0), 6);
      trig_send(trig_bundle(CmdPrePb, 4, 0, 0), 8);
      check(pd_dpi_trig_state(trig_model) == 0, "model not back in state 0 after a target of 15");
      trig_send(trig_bundle(CmdAct, 0, 0, 0), 20);
      trig_disarm();
      apb_read(TrigBase + 16'(SeqStatus), value);
      check(value[3:0] == 4'(pd_dpi_trig_state(trig_model)),
            $sformatf("SEQ_STATUS state %0d after targets beyond the states, model %0d", value[3:0],
                      pd_dpi_trig_state(trig_model)));
    end

    trig_finish();
    drain();
    apb_read(RegTrigCount, trig_count);
    apb_read(RegTrigLine, trig_line);
    end_capture();
    trig_scan_records(trig_count, trig_line, 1'b0, 0);

    // fires with capture off
    trig_begin();
    trig_fire_discarded("with capture off");
  endtask
