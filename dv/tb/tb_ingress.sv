module tb_ingress #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
);

  import pd_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned Depth = Cfg.SkidDepth;
  localparam int unsigned Phases = PhasesPerClock;
  localparam pd_ts_t TsMask = (Cfg.TsWidth >= TsMaxWidth) ? '1 : ((pd_ts_t'(1) << Cfg.TsWidth) - 1);
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned LatencyEmpty = 2;
  localparam longint unsigned WatchdogClocks = 400000;

  typedef pd_slot_t [NumSubch-1:0][Phases-1:0] taps_t;

  typedef struct packed {
    pd_cmd_e   cmd;
    logic      ap;
    pd_rank_t  rank;
    pd_bg_t    bg;
    pd_bank_t  bank;
    pd_addr_t  addr;
    pd_itime_t itime;
    pd_ts_t    ts;
  } record_t;

  // design under test
  logic                     clk;
  logic                     rst_n;
  taps_t                    tap;
  logic      [        63:0] systime;
  logic                     systime_load;
  pd_itime_t                stamp_itime;
  pd_ts_t                   stamp_ts;
  pd_itime_t                now;
  logic                     load_seen;
  pd_itime_t                load_itime;
  pd_ts_t                   offset;
  pd_rec_t                  tl_rec;
  pd_lanes_t [NumSubch-1:0] lanes;
  pd_drop_t  [NumSubch-1:0] drops;
  pd_itime_t [NumSubch-1:0] released;

  pd_timebase #(
    .Cfg(Cfg)
  ) u_timebase (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .systime_i     (systime),
    .systime_load_i(systime_load),
    .stamp_itime_o (stamp_itime),
    .stamp_ts_o    (stamp_ts),
    .now_o         (now),
    .load_seen_o   (load_seen),
    .load_itime_o  (load_itime),
    .offset_o      (offset),
    .tl_rec_o      (tl_rec)
  );

  pd_ingress #(
    .Cfg   (Cfg),
    .slot_t(pd_slot_t)
  ) u_ingress (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .tap_i         (tap),
    .stamp_itime_i (stamp_itime),
    .stamp_ts_i    (stamp_ts),
    .lanes_o       (lanes),
    .drop_o        (drops),
    .released_o    (released)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // reference model state
  longint unsigned                              clock_index;
  pd_ts_t                                       model_offset;
  logic                                         model_load_seen;
  pd_itime_t                                    model_load_itime;
  record_t                                      skid             [NumSubch][$];
  record_t                                      sampled_last     [NumSubch][$];
  record_t                                      sampled_before   [NumSubch][$];

  // expected outputs after the last edge
  logic            [NumSubch-1:0][NumLanes-1:0] exp_lane_valid;
  record_t         [NumSubch-1:0][NumLanes-1:0] exp_lane;
  pd_drop_t        [NumSubch-1:0]               exp_drop;
  pd_itime_t       [NumSubch-1:0]               exp_released;
  pd_itime_t                                    exp_stamp_itime;
  pd_itime_t                                    exp_now;
  logic                                         exp_tl_valid;
  pd_ts_t                                       exp_tl_new;
  pd_ts_t                                       exp_tl_old;
  pd_itime_t                                    exp_tl_itime;

  // statistics and checks
  int                                           errors;
  longint unsigned                              clocks;
  longint unsigned                              commands_in;
  longint unsigned                              commands_out;
  longint unsigned                              commands_dropped;
  longint unsigned                              full_lane_clocks;
  longint unsigned                              hold_events;
  longint unsigned                              loads;
  longint unsigned                              resets;
  longint unsigned                              latency_min;
  longint unsigned                              latency_max;
  longint unsigned                              phase_drops;

  function automatic pd_ts_t stamp(pd_itime_t itime, pd_ts_t base_offset);
    return (itime + base_offset) & TsMask;
  endfunction

  function automatic string record_text(record_t rec);
    return $sformatf(
        "cmd %0d rank %0d bg %0d bank %0d addr %05h itime %0d ts %0h",
        rec.cmd,
        rec.rank,
        rec.bg,
        rec.bank,
        rec.addr,
        rec.itime,
        rec.ts
    );
  endfunction

  // clocks from the edge that sampled a command to the last edge
  function automatic longint unsigned latency(pd_itime_t itime);
    return clock_index - 1 - (itime >> 3);
  endfunction

  task automatic fail(string message);
    errors++;
    $error("clock %0d: %s", clock_index, message);
  endtask

  // model: clear on reset
  task automatic model_reset();
    clock_index      = 0;
    model_offset     = '0;
    model_load_seen  = 1'b0;
    model_load_itime = '0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      skid[subch].delete();
      sampled_last[subch].delete();
      sampled_before[subch].delete();
    end
    exp_lane_valid  = '0;
    exp_lane        = '0;
    exp_drop        = '0;
    exp_released    = '0;
    exp_stamp_itime = '0;
    exp_now         = '0;
    exp_tl_valid    = 1'b0;
    exp_tl_new      = '0;
    exp_tl_old      = '0;
    exp_tl_itime    = '0;
  endtask

  // model: the skid buffers at one edge, with the commands sampled two edges before
  task automatic model_release();
    longint unsigned hold_clock;
    logic            hold_any;
    for (int subch = 0; subch < NumSubch; subch++) begin
      int room;
      room = Depth - skid[subch].size();
      exp_drop[subch] = '0;
      for (int index = 0; index < sampled_before[subch].size(); index++) begin
        if (index < room) begin
          skid[subch].push_back(sampled_before[subch][index]);
        end else begin
          if (!exp_drop[subch].valid) begin
            exp_drop[subch].first_itime = sampled_before[subch][index].itime;
            exp_drop[subch].first_ts    = sampled_before[subch][index].ts;
          end
          exp_drop[subch].valid = 1'b1;
          exp_drop[subch].count = exp_drop[subch].count + 1'b1;
          if (!exp_drop[subch].ranks[sampled_before[subch][index].rank]) begin
            exp_drop[subch].first_phase[sampled_before[subch][index].rank] =
                pd_phase_t'(sampled_before[subch][index].itime);
          end
          exp_drop[subch].ranks[sampled_before[subch][index].rank] = 1'b1;
          exp_drop[subch].last_itime = sampled_before[subch][index].itime;
          exp_drop[subch].last_ts = sampled_before[subch][index].ts;
        end
      end
    end

    // the oldest tap clock that some subchannel must keep past this edge
    hold_any   = 1'b0;
    hold_clock = '1;
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (skid[subch].size() > NumLanes) begin
        if (!hold_any || (skid[subch][NumLanes].itime >> 3) < hold_clock) begin
          hold_clock = skid[subch][NumLanes].itime >> 3;
        end
        hold_any = 1'b1;
      end
    end

    for (int subch = 0; subch < NumSubch; subch++) begin
      int count;
      count = 0;
      while (count < NumLanes && count < skid[subch].size()
             && (!hold_any || (skid[subch][count].itime >> 3) <= hold_clock)) begin
        count++;
      end
      // a subchannel never holds itself back, so a shortfall is another one's hold
      if (count < NumLanes && count < skid[subch].size()) begin
        hold_events++;
      end
      exp_lane_valid[subch] = '0;
      exp_lane[subch]       = '0;
      for (int lane = 0; lane < count; lane++) begin
        exp_lane_valid[subch][lane] = 1'b1;
        exp_lane[subch][lane]       = skid[subch].pop_front();
      end
      if (skid[subch].size() != 0) begin
        exp_released[subch] = skid[subch][0].itime;
      end else begin
        exp_released[subch] = (clock_index >= 1) ? (clock_index - 1) * Phases : 0;
      end
    end
  endtask

  // model: one rising edge, with the inputs that it samples
  task automatic model_edge(taps_t slots, logic load, logic [63:0] time_value);
    pd_itime_t clock_itime;
    clock_itime  = clock_index * Phases;

    exp_tl_valid = load;
    if (load) begin
      exp_tl_old       = stamp(clock_itime, model_offset);
      model_offset     = (time_value - clock_itime) & TsMask;
      exp_tl_new       = time_value & TsMask;
      exp_tl_itime     = clock_itime;
      model_load_seen  = 1'b1;
      model_load_itime = clock_itime;
      loads++;
    end

    model_release();

    for (int subch = 0; subch < NumSubch; subch++) begin
      sampled_before[subch] = sampled_last[subch];
      sampled_last[subch].delete();
      for (int phase = 0; phase < Phases; phase++) begin
        if (slots[subch][phase].valid) begin
          record_t rec;
          rec.cmd   = slots[subch][phase].cmd;
          rec.ap    = slots[subch][phase].ap;
          rec.rank  = slots[subch][phase].rank;
          rec.bg    = slots[subch][phase].bg;
          rec.bank  = slots[subch][phase].bank;
          rec.addr  = slots[subch][phase].addr;
          rec.itime = clock_itime + phase;
          rec.ts    = stamp(clock_itime + phase, model_offset);
          sampled_last[subch].push_back(rec);
          commands_in++;
        end
      end
    end

    exp_stamp_itime = clock_itime;
    exp_now         = clock_itime + Phases;
    clock_index++;
  endtask

  // compare every output with the model after the last edge
  task automatic check_outputs();
    if (now !== exp_now) fail($sformatf("now %0d, expected %0d", now, exp_now));
    if (stamp_itime !== exp_stamp_itime) begin
      fail($sformatf("stamp itime %0d, expected %0d", stamp_itime, exp_stamp_itime));
    end
    if (offset !== model_offset || stamp_ts !== stamp(exp_stamp_itime, model_offset)) begin
      fail($sformatf(
           "offset %0h, stamp timestamp %0h, expected offset %0h", offset, stamp_ts, model_offset));
    end
    if (load_seen !== model_load_seen || (model_load_seen && load_itime !== model_load_itime)) begin
      fail($sformatf(
           "load seen %b at %0d, expected %b at %0d",
           load_seen,
           load_itime,
           model_load_seen,
           model_load_itime
           ));
    end
    if (tl_rec.valid !== exp_tl_valid) begin
      fail($sformatf("time-load record valid %b, expected %b", tl_rec.valid, exp_tl_valid));
    end else if (exp_tl_valid) begin
      logic [MaxRecBytes*8-1:0] data;
      data = '0;
      data[7:0]    = KIND_TIME_LOAD;
      data[64+:64] = exp_tl_new;
      data[128+:64] = exp_tl_old;
      if (tl_rec.itime !== exp_tl_itime || tl_rec.ts !== exp_tl_new || tl_rec.cls !== CLS_TIME_LOAD
          || tl_rec.len !== 6'd24 || tl_rec.data !== data) begin
        fail($sformatf(
             "time-load record itime %0d ts %0h len %0d data %h, expected itime %0d new %0h old %0h",
             tl_rec.itime,
             tl_rec.ts,
             tl_rec.len,
             tl_rec.data,
             exp_tl_itime,
             exp_tl_new,
             exp_tl_old
             ));
      end
    end

    for (int subch = 0; subch < NumSubch; subch++) begin
      int valid_lanes;
      valid_lanes = 0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        pd_lane_t got;
        record_t  want;
        got  = lanes[subch][lane];
        want = exp_lane[subch][lane];
        if (got.valid !== exp_lane_valid[subch][lane]) begin
          fail($sformatf(
               "subchannel %0d lane %0d valid %b, expected %b (%s)",
               subch,
               lane,
               got.valid,
               exp_lane_valid[subch][lane],
               record_text(
                   want
               )
               ));
        end else if (exp_lane_valid[subch][lane]) begin
          valid_lanes++;
          if (got.cmd !== want.cmd || got.ap !== want.ap || got.rank !== want.rank
              || got.bg !== want.bg || got.bank !== want.bank || got.addr !== want.addr
              || got.itime !== want.itime || got.ts !== want.ts || got.row_known !== 1'b0
              || got.row !== '0) begin
            fail($sformatf(
                 "subchannel %0d lane %0d holds cmd %0d rank %0d bg %0d bank %0d addr %05h itime %0d ts %0h row %b/%0h, expected %s",
                 subch,
                 lane,
                 got.cmd,
                 got.rank,
                 got.bg,
                 got.bank,
                 got.addr,
                 got.itime,
                 got.ts,
                 got.row_known,
                 got.row,
                 record_text(
                     want
                 )
                 ));
          end
          if (latency(got.itime) < latency_min) latency_min = latency(got.itime);
          if (latency(got.itime) > latency_max) latency_max = latency(got.itime);
          commands_out++;
        end
      end
      if (valid_lanes == NumLanes) full_lane_clocks++;

      if (drops[subch] !== exp_drop[subch]) begin
        fail($sformatf(
             "subchannel %0d drop %b count %0d ranks %04h first %0d/%0h last %0d/%0h, expected %b count %0d ranks %04h first %0d/%0h last %0d/%0h",
             subch,
             drops[subch].valid,
             drops[subch].count,
             drops[subch].ranks,
             drops[subch].first_itime,
             drops[subch].first_ts,
             drops[subch].last_itime,
             drops[subch].last_ts,
             exp_drop[subch].valid,
             exp_drop[subch].count,
             exp_drop[subch].ranks,
             exp_drop[subch].first_itime,
             exp_drop[subch].first_ts,
             exp_drop[subch].last_itime,
             exp_drop[subch].last_ts
             ));
      end
      if (drops[subch].valid === 1'b1) begin
        commands_dropped += drops[subch].count;
        phase_drops += drops[subch].count;
      end

      if (released[subch] !== exp_released[subch]) begin
        fail(
            $sformatf(
            "subchannel %0d released %0d, expected %0d", subch, released[subch], exp_released[subch]
            ));
      end
    end
  endtask

  // Every edge is checked and modelled by the clock process below, so that the
  // large check and model tasks have one caller each. The test sequence leaves
  // the inputs of the next edge in next_* and waits past the falling edge.
  taps_t        next_slots;
  logic         next_load;
  logic  [63:0] next_time;
  logic         release_request;
  string        reset_name;

  task automatic drive_next();
    tap          = next_slots;
    systime_load = next_load;
    systime      = next_time;
    model_edge(next_slots, next_load, next_time);
    next_slots = '0;
    next_load  = 1'b0;
    next_time  = '0;
    clocks++;
    if (clocks > WatchdogClocks) begin
      $fatal(1, "watchdog: %0d clocks without an end", clocks);
    end
  endtask

  // inputs toggle while reset is low and must be ignored
  task automatic drive_noise();
    taps_t noise;
    noise = '0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      fill_subch(noise, subch, $urandom_range(0, 8), 1'b0);
    end
    tap          = noise;
    systime_load = 1'b1;
    systime      = {$urandom, $urandom};
  endtask

  logic running = 1'b0;

  always @(negedge clk) begin
    if (!running) begin
      // nothing to check before the power-on reset has taken effect
    end else if (rst_n) begin
      check_outputs();
      drive_next();
    end else begin
      check_reset_outputs(reset_name);
      if (release_request) begin
        release_request = 1'b0;
        rst_n           = 1'b1;
        drive_next();
      end else begin
        drive_noise();
      end
    end
  end

  // one clock with the given inputs
  task automatic tick(taps_t slots, logic load = 1'b0, logic [63:0] time_value = '0);
    next_slots = slots;
    next_load  = load;
    next_time  = time_value;
    @(negedge clk);
    #1;
  endtask

  // stimulus
  function automatic pd_slot_t random_slot(bit one_cycle);
    pd_slot_t slot;
    int unsigned code;
    slot.valid = 1'b1;
    if (one_cycle) begin
      code = $urandom_range(4, 14);
      if (code > 10) code += 2;
    end else if ($urandom_range(0, 49) == 0) begin
      code = $urandom_range(17, 31);
    end else begin
      code = $urandom_range(1, 16);
    end
    slot.cmd  = pd_cmd_e'(code);
    slot.ap   = $urandom_range(0, 1);
    slot.rank = pd_rank_t'($urandom_range(0, Cfg.NumRanks - 1));
    slot.bg   = pd_bg_t'($urandom_range(0, Cfg.NumBankGroups - 1));
    slot.bank = pd_bank_t'($urandom_range(0, Cfg.NumBanksPerGroup - 1));
    slot.addr = pd_addr_t'($urandom);
    return slot;
  endfunction

  // count commands in distinct random phases of one subchannel
  function automatic void fill_subch(ref taps_t slots, input int subch, input int count,
                                     input bit one_cycle = 1'b1);
    int placed;
    placed = 0;
    while (placed < count) begin
      int phase;
      phase = $urandom_range(0, Phases - 1);
      if (!slots[subch][phase].valid) begin
        slots[subch][phase] = random_slot(one_cycle);
        placed++;
      end
    end
  endfunction

  function automatic taps_t idle_taps();
    return '0;
  endfunction

  // wait for the edge after the last tick, without driving it
  task automatic after_edge();
    @(posedge clk);
    #1;
  endtask

  task automatic idle(int count);
    repeat (count) tick(idle_taps());
  endtask

  // empty the pipeline, then check that every command came out or was counted
  task automatic drain(string name);
    idle(Depth / NumLanes * NumSubch + 8);
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (skid[subch].size() != 0 || sampled_last[subch].size() != 0
          || sampled_before[subch].size() != 0) begin
        fail($sformatf(
             "%s: model still holds commands of subchannel %0d after the drain", name, subch));
      end
    end
    if (commands_in != commands_out + commands_dropped) begin
      fail($sformatf(
           "%s: %0d commands in, %0d on lanes, %0d dropped",
           name,
           commands_in,
           commands_out,
           commands_dropped
           ));
    end
  endtask

  task automatic check_reset_outputs(string name);
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (lanes[subch] !== '0 || drops[subch] !== '0 || released[subch] !== '0) begin
        fail($sformatf("%s: subchannel %0d outputs not at their reset values", name, subch));
      end
    end
    if (now !== '0 || stamp_itime !== '0 || offset !== '0 || load_seen !== 1'b0 || tl_rec.valid !== 1'b0) begin
      fail($sformatf("%s: time base outputs not at their reset values", name));
    end
  endtask

  // reset, asserted between edges, then released with the given inputs for the
  // first edge after it
  task automatic apply_reset(string name, int cycles, taps_t slots = '0, logic load = 1'b0,
                             logic [63:0] time_value = '0);
    @(negedge clk);
    #(HalfPeriod / 2);
    reset_name = name;
    rst_n      = 1'b0;
    #1;
    check_reset_outputs(name);
    model_reset();
    commands_in = commands_out + commands_dropped;
    resets++;
    repeat (cycles) @(negedge clk);
    #1;
    next_slots      = slots;
    next_load       = load;
    next_time       = time_value;
    release_request = 1'b1;
    @(negedge clk);
    #1;
  endtask

  // directed: a command in the first clock after reset, with latency two
  task automatic test_first_cycle();
    taps_t slots;
    $display("test: command in the first clock after reset");
    slots = '0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      slots[subch][subch%Phases] = random_slot(1'b0);
    end
    apply_reset("first clock", 3, slots);
    tick(idle_taps());
    tick(idle_taps());
    after_edge();
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (lanes[subch][0].valid !== 1'b1 || lanes[subch][0].itime !== pd_itime_t'(subch % Phases)
          || lanes[subch][0].ts !== pd_ts_t'(subch % Phases)) begin
        fail($sformatf(
             "first clock: subchannel %0d lane 0 valid %b itime %0d ts %0d two clocks after the edge",
             subch,
             lanes[subch][0].valid,
             lanes[subch][0].itime,
             lanes[subch][0].ts
             ));
      end
    end
    drain("first clock");
    if (latency_min != LatencyEmpty) begin
      fail($sformatf(
           "first clock: latency %0d with an empty skid buffer, expected %0d",
           latency_min,
           LatencyEmpty
           ));
    end
  endtask

  // directed: five to eight one-cycle commands in one clock, no loss while there is room
  task automatic test_bursts();
    $display("test: bursts of five to eight commands in one clock");
    phase_drops = 0;
    for (int count = 5; count <= 8; count++) begin
      taps_t slots;
      slots = '0;
      for (int subch = 0; subch < NumSubch; subch++) fill_subch(slots, subch, count);
      tick(slots);
      idle(3);
    end
    for (int round = 0; round < 3; round++) begin
      taps_t slots;
      slots = '0;
      for (int subch = 0; subch < NumSubch; subch++) fill_subch(slots, subch, $urandom_range(5, 8));
      tick(slots);
      tick(idle_taps());
    end
    // back to back bursts until the buffer is close to full
    for (int burst = 0; burst < (Depth - Phases) / (Phases - NumLanes); burst++) begin
      taps_t slots;
      slots = '0;
      for (int subch = 0; subch < NumSubch; subch++) fill_subch(slots, subch, Phases);
      tick(slots);
    end
    drain("bursts");
    if (phase_drops != 0)
      fail($sformatf("bursts: %0d commands dropped with room left", phase_drops));
  endtask

  // directed: sustained overload on subchannel 0, exact drop count
  task automatic test_overload();
    localparam int unsigned OverloadClocks = 40;
    int unsigned fill_clocks;
    int unsigned expected;
    $display("test: sustained overload");
    // eight in and five out a clock gains three a clock, and the first loss
    // comes once the buffer holds more than Depth - 8 at the start of a clock
    fill_clocks = (Depth - Phases) / (Phases - NumLanes) + 1;
    expected    = (Phases - NumLanes) * (OverloadClocks - fill_clocks);
    phase_drops = 0;
    for (int clock = 0; clock < OverloadClocks; clock++) begin
      taps_t slots;
      slots = '0;
      fill_subch(slots, 0, Phases);
      tick(slots);
    end
    drain("overload");
    $display("test: sustained overload, %0d dropped in %0d clocks, expected %0d", phase_drops,
             OverloadClocks, expected);
    if (phase_drops != expected) begin
      fail($sformatf("overload: %0d commands dropped, expected %0d", phase_drops, expected));
    end
  endtask

  // directed: subchannel 0 backed up, subchannel 1 waits for it
  task automatic test_in_step();
    longint unsigned holds_before;
    longint unsigned waited;
    $display("test: in-step release with one subchannel backed up");
    if (NumSubch < 2) begin
      $display("test: in-step release skipped, one subchannel in this build");
      return;
    end
    holds_before = hold_events;
    waited       = 0;
    for (int clock = 0; clock < 16 + Depth / NumLanes; clock++) begin
      taps_t slots;
      slots = '0;
      if (clock < 16) fill_subch(slots, 0, Phases);
      fill_subch(slots, 1, 1);
      tick(slots);
      after_edge();
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lanes[1][lane].valid === 1'b1) begin
          if ((lanes[1][lane].itime >> 3) > (released[0] >> 3)) begin
            fail($sformatf(
                 "in step: subchannel 1 released tap clock %0d while subchannel 0 holds %0d",
                 lanes[1][lane].itime >> 3,
                 released[0] >> 3
                 ));
          end
          if (latency(lanes[1][lane].itime) > waited) waited = latency(lanes[1][lane].itime);
        end
      end
    end
    drain("in step");
    if (hold_events == holds_before) fail("in step: no record was held for another subchannel");
    if (waited <= LatencyEmpty) begin
      fail($sformatf("in step: subchannel 1 never waited, longest latency %0d", waited));
    end
    $display("test: in-step release, subchannel 1 waited up to %0d clocks", waited);
  endtask

  // directed: loads in the clock of commands, back to back, and near the wrap
  task automatic test_load();
    taps_t        slots;
    logic  [63:0] value;
    $display("test: system-time loads");
    for (int round = 0; round < 4; round++) begin
      longint unsigned load_clock;
      slots = '0;
      for (int subch = 0; subch < NumSubch; subch++) fill_subch(slots, subch, NumLanes);
      value      = (round == 3) ? 64'(TsMask) - 64'd3 : {$urandom, $urandom};
      load_clock = clock_index;
      tick(slots, 1'b1, value);
      tick(idle_taps());
      tick(idle_taps());
      after_edge();
      for (int subch = 0; subch < NumSubch; subch++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (lanes[subch][lane].valid !== 1'b1 || (lanes[subch][lane].itime >> 3) != load_clock) begin
            fail($sformatf(
                 "load: subchannel %0d lane %0d is not a command of the load clock", subch, lane));
          end else if (lanes[subch][lane].ts !== ((value + lanes[subch][lane].itime[2:0]) & TsMask)) begin
            fail($sformatf(
                 "load: subchannel %0d phase %0d stamped %0h, expected %0h",
                 subch,
                 lanes[subch][lane].itime[2:0],
                 lanes[subch][lane].ts,
                 (value + lanes[subch][lane].itime[2:0]) & TsMask
                 ));
          end
        end
      end
      idle(2);
    end
    slots = '0;
    fill_subch(slots, 0, 3);
    tick(slots, 1'b1, {$urandom, $urandom});
    tick(slots, 1'b1, {$urandom, $urandom});
    tick(idle_taps(), 1'b1, {$urandom, $urandom});
    drain("load");
  endtask

  // directed: reset while the buffers hold commands, then a command at once
  task automatic test_reset_mid_traffic();
    taps_t slots;
    $display("test: reset in mid-traffic");
    for (int clock = 0; clock < 10; clock++) begin
      slots = '0;
      for (int subch = 0; subch < NumSubch; subch++) fill_subch(slots, subch, Phases);
      tick(slots, clock == 4, {$urandom, $urandom});
    end
    if (skid[0].size() == 0) fail("reset: the skid buffer was empty before the reset");
    slots = '0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      slots[subch][Phases-1] = random_slot(1'b0);
    end
    apply_reset("mid-traffic", 2, slots);
    tick(idle_taps());
    tick(idle_taps());
    after_edge();
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (lanes[subch][0].valid !== 1'b1 || lanes[subch][0].itime !== pd_itime_t'(Phases - 1)) begin
        fail($sformatf(
             "mid-traffic reset: subchannel %0d lane 0 valid %b itime %0d",
             subch,
             lanes[subch][0].valid,
             lanes[subch][0].itime
             ));
      end
    end
    drain("mid-traffic reset");
  endtask

  // random traffic in modes that change every few dozen clocks
  task automatic test_random(int unsigned total_clocks);
    int unsigned mode[NumSubch];
    $display("test: random traffic, %0d clocks", total_clocks);
    for (int unsigned clock = 0; clock < total_clocks; clock++) begin
      taps_t        slots;
      logic         load;
      logic  [63:0] value;
      if (clock % 48 == 0) begin
        for (int subch = 0; subch < NumSubch; subch++) mode[subch] = $urandom_range(0, 5);
      end
      slots = '0;
      for (int subch = 0; subch < NumSubch; subch++) begin
        int count;
        case (mode[subch])
          0: count = 0;
          1: count = ($urandom_range(0, 3) == 0) ? 1 : 0;
          2: count = $urandom_range(0, 5);
          3: count = $urandom_range(3, 6);
          4: count = $urandom_range(5, 8);
          default: count = ($urandom_range(0, 9) == 0) ? 8 : $urandom_range(0, 2);
        endcase
        fill_subch(slots, subch, count, $urandom_range(0, 1));
      end
      load = $urandom_range(0, 199) == 0;
      value = ($urandom_range(0, 3) == 0) ?
          64'(TsMask) - $urandom_range(0, 400) : {$urandom, $urandom};
      tick(slots, load, value);
      if ($urandom_range(0, 4999) == 0) begin
        slots = '0;
        for (int subch = 0; subch < NumSubch; subch++) begin
          fill_subch(slots, subch, $urandom_range(0, 8));
        end
        apply_reset("random", $urandom_range(1, 4), slots, $urandom_range(0, 1), {$urandom, $urandom
                    });
      end
    end
    drain("random");
  endtask

  initial begin
    int unsigned random_clocks;
    errors           = 0;
    clocks           = 0;
    commands_in      = 0;
    commands_out     = 0;
    commands_dropped = 0;
    full_lane_clocks = 0;
    hold_events      = 0;
    loads            = 0;
    resets           = 0;
    latency_min      = '1;
    latency_max      = 0;
    if (!$value$plusargs("random_clocks=%d", random_clocks)) random_clocks = 20000;

    rst_n           = 1'b0;
    tap             = '0;
    systime         = '0;
    systime_load    = 1'b0;
    next_slots      = '0;
    next_load       = 1'b0;
    next_time       = '0;
    release_request = 1'b0;
    reset_name      = "power-on";
    model_reset();
    #1;
    running = 1'b1;
    repeat (3) @(negedge clk);
    #1;
    release_request = 1'b1;
    @(negedge clk);
    #1;

    test_first_cycle();
    test_bursts();
    test_overload();
    test_in_step();
    test_load();
    test_reset_mid_traffic();
    test_random(random_clocks);

    if (commands_dropped == 0) fail("no command was dropped in the whole run");
    if (full_lane_clocks == 0) fail("no clock used all five lanes");
    if (NumSubch > 1 && hold_events == 0) fail("no record was held for another subchannel");
    if (loads == 0) fail("no load");

    $display("tb_ingress: %0d subchannels, %0d clocks, %0d commands, %0d on lanes, %0d dropped",
             NumSubch, clocks, commands_in, commands_out, commands_dropped);
    $display(
        "tb_ingress: %0d clocks with five lanes, %0d holds for another subchannel, %0d loads, %0d resets",
        full_lane_clocks, hold_events, loads, resets);
    $display("tb_ingress: latency %0d to %0d clocks after the sampling edge", latency_min,
             latency_max);
    if (errors != 0) begin
      $fatal(1, "tb_ingress: %0d errors", errors);
    end
    $display("tb_ingress: PASS");
    $finish;
  end

endmodule
