module tb_top #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
);
  import pd_pkg::*;
  import pd_tb_pkg::*;
  import pd_host_sched_pkg::*;

  localparam int NumSubch = int'(Cfg.NumSubch);
  localparam int LinesPerClock = int'(lines_per_clock(Cfg.NumSubch));
  localparam int TsWidth = int'(Cfg.TsWidth);
  localparam longint unsigned TsMask = (TsWidth >= 64) ? 64'hFFFF_FFFF_FFFF_FFFF : ((64'd1 << TsWidth) - 64'd1);
  localparam int BufferLines = int'(Cfg.BufferKiB) * 16;
  localparam int BufferBlocks = BufferLines / LinesPerBlock;
  localparam int ReleasePerClock = NumLanes;
  localparam int QuietClocks = 40;
  localparam int RunDueClocks = 65536 / 8 + 64;
  localparam int ViolationLatencyLimit = 16;
  localparam int RuleRcd = 19;
  localparam int TimingRcd = 0;
  localparam int TimingRaaMmt = 30;
  localparam int SkidSafeLimit = int'(Cfg.SkidDepth) - 8;
  // wide builds simulate slowly, so their traffic phases are shorter
  localparam int Shorten = (NumSubch > 2) ? NumSubch : 1;

  // AXI channels at the build's data width
  localparam int AxiWidth = int'(Cfg.AxiDataWidth);

  typedef struct packed {
    logic [AxiWidth-1:0]   data;
    logic [AxiWidth/8-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [DefAxiIdWidth-1:0] id;
    logic [AxiWidth-1:0]      data;
    logic [1:0]               resp;
    logic                     last;
  } axi_r_t;

  typedef struct packed {
    pd_axi_ax_t aw;
    logic       aw_valid;
    axi_w_t     w;
    logic       w_valid;
    logic       b_ready;
    pd_axi_ax_t ar;
    logic       ar_valid;
    logic       r_ready;
  } axi_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    pd_axi_b_t b;
    logic      b_valid;
    logic      ar_ready;
    axi_r_t    r;
    logic      r_valid;
  } axi_rsp_t;

  typedef pd_slot_t [7:0] phase_slots_t;
  typedef pd_slot_t [NumSubch-1:0][7:0] bundle_t;
  typedef bit [511:0] line_t;

  typedef enum int {
    TrafficIdle,
    TrafficRandom,
    TrafficSamePhase,
    TrafficBurst,
    TrafficOverload,
    TrafficFull,
    TrafficLegal
  } traffic_e;

  // ports
  logic        clk;
  logic        rst_ni;
  bundle_t     tap;
  logic [63:0] systime;
  logic        systime_load;
  logic        trig_in;
  logic        trig_out;
  pd_apb_req_t apb_req;
  pd_apb_rsp_t apb_rsp;
  axi_req_t    axi_req;
  axi_rsp_t    axi_rsp;
  logic        irq;

  pd_top #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .tap_i         (tap),
    .systime_i     (systime),
    .systime_load_i(systime_load),
    .trig_i        (trig_in),
    .trig_o        (trig_out),
    .apb_req_i     (apb_req),
    .apb_rsp_o     (apb_rsp),
    .axi_req_o     (axi_req),
    .axi_rsp_i     (axi_rsp),
    .irq_o         (irq)
  );

  tb_axi_mem #(
    .req_t    (axi_req_t),
    .rsp_t    (axi_rsp_t),
    .DataWidth(AxiWidth)
  ) axi_mem (
    .clk_i (clk),
    .rst_ni(rst_ni),
    .req_i (axi_req),
    .rsp_o (axi_rsp)
  );

  // clock and clock count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle;
  longint unsigned total_clocks;
  longint unsigned max_clocks;

  always @(posedge clk) begin
    cycle <= rst_ni ? cycle + 1 : 64'd0;
    total_clocks <= total_clocks + 1;
    if (total_clocks > max_clocks) begin
      $error("watchdog: %0d clocks without the test ending", total_clocks);
      $finish;
    end
  end

  // checks
  int errors;
  string test_name;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  // time base as the specification defines it
  longint unsigned offset;
  bit log_on;
  bit log_optional;
  chandle sb;
  chandle mon_dec;
  chandle buf_dec;
  longint unsigned logged_commands;
  longint unsigned logged_loads;
  longint unsigned logged_by_code [32];
  longint unsigned same_phase_pairs;
  longint unsigned clocks_with_burst [9];
  bit [7:0] occupancy_ring [64];
  longint unsigned occupancy_cycle [64];

  always @(negedge rst_ni) offset = 0;

  always @(posedge clk) begin
    if (rst_ni) begin
      longint unsigned base;
      bit [7:0] both;
      base = 8 * cycle;
      if (systime_load) begin
        longint unsigned old_ts;
        old_ts = (base + offset) & TsMask;
        offset = (systime - base) & TsMask;
        logged_loads++;
        if (log_on) begin
          pd_dpi_sb_load(sb, base, systime & TsMask, old_ts, int'(log_optional));
        end
      end
      both = 8'hFF;
      for (int s = 0; s < NumSubch; s++) begin
        int count;
        bit [7:0] mask;
        count = 0;
        mask = '0;
        for (int p = 0; p < 8; p++) begin
          if (tap[s][p].valid) begin
            longint unsigned itime;
            itime = base + longint'(p);
            count++;
            mask[p] = 1'b1;
            logged_commands++;
            if (!qual_note(s, tap[s][p], (itime + offset) & TsMask) && log_on) begin
              logged_by_code[int'(tap[s][p].cmd)]++;
              pd_dpi_sb_cmd(sb, s, int'(tap[s][p].cmd), int'(tap[s][p].ap), int'(tap[s][p].rank),
                            int'(tap[s][p].bg), int'(tap[s][p].bank), int'(tap[s][p].addr), itime,
                            (itime + offset) & TsMask, int'(log_optional));
            end
          end
        end
        clocks_with_burst[count]++;
        both &= mask;
        if (s == 0) begin
          occupancy_ring[cycle % 64] = mask;
          occupancy_cycle[cycle % 64] = cycle;
        end
      end
      if (NumSubch > 1) begin
        same_phase_pairs += longint'($countones(both));
      end
    end
  end

  // traffic generator
  traffic_e traffic;
  int density;
  int max_per_clock;
  int burst_percent;
  int full_count;
  int outside_percent;
  int skid_limit;
  int force_phases;
  bit [7:0] force_mask;
  bit carry [NumSubch];
  bundle_t bundle_queue [$];
  bit load_request;
  longint unsigned load_value;
  bit load_with_commands;
  // loads in step with bundle_queue: entry n applies in the clock of the n-th queued bundle
  typedef struct {
    bit load;
    longint unsigned value;
  } planned_load_t;
  planned_load_t load_queue [$];
  pd_host_sched sched;

  longint unsigned skid_clock [NumSubch][64];
  int skid_head [NumSubch];
  int skid_count [NumSubch];
  longint unsigned model_clock;
  int skid_peak;

  function automatic pd_slot_t make_slot(int cmd);
    pd_slot_t slot;
    slot = '0;
    slot.valid = 1'b1;
    slot.cmd = pd_cmd_e'(cmd);
    slot.rank = pd_rank_t'($urandom_range(Cfg.NumRanks - 1));
    slot.bg = pd_bg_t'($urandom_range(Cfg.NumBankGroups - 1));
    slot.bank = pd_bank_t'($urandom_range(Cfg.NumBanksPerGroup - 1));
    case (cmd)
      CmdAct: slot.addr = pd_addr_t'($urandom_range(18'h3FFFF));
      CmdRd, CmdWr: begin
        slot.addr = pd_addr_t'($urandom_range(11'h7FF));
        slot.ap = 1'($urandom_range(1));
      end
      CmdMrw: slot.addr = pd_addr_t'($urandom_range(16'hFFFF));
      CmdMrr: slot.addr = pd_addr_t'($urandom_range(8'hFF));
      default: slot.addr = ($urandom_range(7) == 0) ? pd_addr_t'($urandom_range(18'h3FFFF)) : '0;
    endcase
    // a one-CK slot with a code outside the command table, every field random
    if (outside_percent > 0 && !two_ck(cmd) && $urandom_range(99) < outside_percent) begin
      slot.cmd = pd_cmd_e'(outside_code());
      slot.ap = 1'($urandom_range(1));
      slot.addr = pd_addr_t'($urandom_range(18'h3FFFF));
    end
    return slot;
  endfunction

  // places count commands in one clock, keeping the slot after a two-CK command empty
  function automatic phase_slots_t place(int count, bit one_ck_only, bit blocked_first, output bit carry_out);
    phase_slots_t slots;
    int kinds [8];
    int first;
    int room;
    int used;
    int allowed;
    int spare;
    int p;
    slots = '0;
    carry_out = 1'b0;
    first = blocked_first ? 1 : 0;
    room = 8 - first;
    if (count > room) count = room;
    if (count <= 0) return slots;
    used = 0;
    for (int i = 0; i < count; i++) begin
      kinds[i] = (!one_ck_only && $urandom_range(1) == 1) ? 2 : 1;
      used += kinds[i];
    end
    allowed = room + ((kinds[count-1] == 2) ? 1 : 0);
    for (int i = 0; i < count && used > allowed; i++) begin
      if (kinds[i] == 2) begin
        kinds[i] = 1;
        used--;
        allowed = room + ((kinds[count-1] == 2) ? 1 : 0);
      end
    end
    spare = allowed - used;
    p = first;
    for (int i = 0; i < count; i++) begin
      int gap;
      gap = 0;
      if (spare > 0 && $urandom_range(2) == 0) gap = $urandom_range(spare, 1);
      spare -= gap;
      p += gap;
      slots[p] = make_slot(kinds[i] == 2 ? random_two_ck() : random_one_ck());
      if (kinds[i] == 2 && p == 7) carry_out = 1'b1;
      p += kinds[i];
    end
    return slots;
  endfunction

  function automatic int random_count();
    int count;
    count = 0;
    for (int p = 0; p < 8; p++) begin
      if ($urandom_range(999) < density) count++;
    end
    return (count > max_per_clock) ? max_per_clock : count;
  endfunction

  function automatic int slots_used(phase_slots_t slots);
    int count;
    count = 0;
    for (int p = 0; p < 8; p++) begin
      if (slots[p].valid) count++;
    end
    return count;
  endfunction

  // skid buffers release in step: no record leaves ahead of an older tap clock held anywhere
  function automatic void skid_release();
    longint unsigned hold;
    hold = 64'hFFFF_FFFF_FFFF_FFFF;
    for (int s = 0; s < NumSubch; s++) begin
      if (skid_count[s] > ReleasePerClock) begin
        longint unsigned held;
        held = skid_clock[s][(skid_head[s] + ReleasePerClock) % 64];
        if (held < hold) hold = held;
      end
    end
    for (int s = 0; s < NumSubch; s++) begin
      int released;
      released = 0;
      while (released < ReleasePerClock && skid_count[s] > 0 && skid_clock[s][skid_head[s]] <= hold) begin
        skid_head[s] = (skid_head[s] + 1) % 64;
        skid_count[s]--;
        released++;
      end
    end
  endfunction

  function automatic bundle_t next_bundle();
    bundle_t bundle;
    bit carry_next [NumSubch];
    bit [7:0] forced;
    bundle = '0;
    forced = '0;
    for (int s = 0; s < NumSubch; s++) carry_next[s] = 1'b0;
    if (!rst_ni) begin
      for (int s = 0; s < NumSubch; s++) skid_count[s] = 0;
    end

    if (bundle_queue.size() > 0 || (traffic == TrafficLegal && sched != null)) begin
      if (bundle_queue.size() > 0) begin
        bundle = bundle_queue.pop_front();
      end else begin
        pd_slot_t legal [MaxSubch][PhasesPerClock];
        sched.next_clock(legal);
        for (int s = 0; s < NumSubch; s++) begin
          for (int p = 0; p < 8; p++) bundle[s][p] = legal[s][p];
        end
      end
      for (int s = 0; s < NumSubch; s++) begin
        carry_next[s] = bundle[s][7].valid && two_ck(int'(bundle[s][7].cmd));
      end
    end else begin
      for (int s = 0; s < NumSubch; s++) begin
        case (traffic)
          TrafficRandom: bundle[s] = place(random_count(), 1'b0, carry[s], carry_next[s]);
          TrafficSamePhase: begin
            if (s == 0) begin
              bundle[0] = place(random_count(), 1'b0, carry[0], carry_next[0]);
            end else begin
              for (int p = 0; p < 8; p++) begin
                if (bundle[0][p].valid) bundle[s][p] = make_slot(int'(bundle[0][p].cmd));
              end
              carry_next[s] = carry_next[0];
            end
          end
          TrafficBurst: begin
            if ($urandom_range(99) < burst_percent) begin
              bundle[s] = place($urandom_range(8, 5), 1'b1, carry[s], carry_next[s]);
            end else begin
              bundle[s] = place(random_count(), 1'b0, carry[s], carry_next[s]);
            end
          end
          TrafficOverload: bundle[s] = place(8 - s % 3, 1'b1, carry[s], carry_next[s]);
          TrafficFull: bundle[s] = place(full_count, 1'b0, carry[s], carry_next[s]);
          default: bundle[s] = '0;
        endcase
      end
    end

    // forced slots on subchannel 0, with same-phase neighbours kept legal
    if (force_phases > 0 && traffic != TrafficIdle) begin
      force_phases--;
      for (int p = 0; p < 8; p++) begin
        if (force_mask[p] && !(p == 0 && carry[0])) begin
          if (p > 0 && bundle[0][p-1].valid && two_ck(int'(bundle[0][p-1].cmd))) bundle[0][p-1] = '0;
          bundle[0][p] = make_slot(random_one_ck());
          forced[p] = 1'b1;
        end
      end
      carry_next[0] = 1'b0;
    end

    // keep the predicted skid occupancy under the limit
    skid_release();
    for (int s = 0; s < NumSubch; s++) begin
      int count;
      if (skid_limit > 0) begin
        for (int p = 7; p >= 0 && skid_count[s] + slots_used(bundle[s]) > skid_limit; p--) begin
          if (bundle[s][p].valid && !(s == 0 && forced[p])) begin
            bundle[s][p] = '0;
            if (p == 7) carry_next[s] = 1'b0;
          end
        end
      end
      count = slots_used(bundle[s]);
      for (int i = 0; i < count && skid_count[s] < 64; i++) begin
        skid_clock[s][(skid_head[s] + skid_count[s]) % 64] = model_clock;
        skid_count[s]++;
      end
      if (skid_count[s] > skid_peak) skid_peak = skid_count[s];
      carry[s] = carry_next[s];
    end
    model_clock++;
    return bundle;
  endfunction

  always @(posedge clk) begin
    tap <= next_bundle();
    if (load_request) begin
      systime <= load_value;
      systime_load <= 1'b1;
      load_request = 1'b0;
    end else if (load_queue.size() > 0) begin
      planned_load_t planned;
      planned = load_queue.pop_front();
      if (planned.load) systime <= planned.value;
      systime_load <= planned.load;
    end else begin
      systime_load <= 1'b0;
    end
  end

  // APB4 requester
  bit apb_busy;
  longint unsigned apb_done_cycle;

  task automatic apb_transfer(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit slverr);
    int waits;
    while (apb_busy) @(posedge clk);
    apb_busy = 1'b1;
    // Start between edges, because Verilator can drop one of two nonblocking writes that back-to-back
    // transfers make to psel in the same time step.
    #1;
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
      if (waits > 1000) begin
        check(1'b0, $sformatf("APB access to 0x%04h got no PREADY in 1000 clocks", address));
        break;
      end
    end
    rdata = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    apb_done_cycle = cycle;
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
    apb_busy = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit slverr;
    apb_transfer(1'b1, address, wdata, rdata, slverr);
    check(!slverr, $sformatf("APB write to 0x%04h answered with PSLVERR", address));
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] rdata);
    bit slverr;
    apb_transfer(1'b0, address, '0, rdata, slverr);
    check(!slverr, $sformatf("APB read of 0x%04h answered with PSLVERR", address));
  endtask

  task automatic expect_reg(input logic [15:0] address, input logic [31:0] expected, input logic [31:0] mask,
                            input string name);
    logic [31:0] value;
    apb_read(address, value);
    check((value & mask) == (expected & mask),
          $sformatf("%s reads 0x%08h, expected 0x%08h (mask 0x%08h)", name, value, expected, mask));
  endtask

  // line monitor
  bit monitor_on;
  bit shadow_on;
  longint unsigned monitor_lines;
  longint unsigned monitor_limit;
  line_t open_line;
  bit open_pending;
  line_t shadow [longint unsigned];
  longint unsigned stray_lines;
  longint unsigned last_activity;

  always @(posedge clk) begin
    if (rst_ni) begin
      bit closed;
      closed = 1'b0;
      if (dut.packer_lines[0].valid || dut.packer_lines[LinesPerClock-1].valid || dut.packer_open_line.valid) begin
        last_activity = total_clocks;
      end
      for (int i = 0; i < LinesPerClock; i++) begin
        if (dut.packer_lines[i].valid) begin
          line_t data;
          data = dut.packer_lines[i].data;
          if (!monitor_on) begin
            stray_lines++;
          end else begin
            if (monitor_lines < monitor_limit) begin
              int new_errors;
              new_errors = pd_dpi_dec_line(mon_dec, data);
              if (new_errors != 0) check(1'b0, $sformatf("decoder: %0d errors in line %0d", new_errors, monitor_lines));
            end
            if (shadow_on) shadow[monitor_lines] = data;
            monitor_lines++;
            closed = 1'b1;
          end
        end
      end
      if (monitor_on) begin
        if (dut.packer_open_line.valid) begin
          open_line = dut.packer_open_line.data;
          open_pending = 1'b1;
          if (shadow_on) shadow[monitor_lines] = open_line;
        end else if (closed) begin
          open_pending = 1'b0;
        end
      end
    end
  end

  // reset values at the ports while reset is asserted
  property p_reset_outputs;
    @(posedge clk) !rst_ni |-> !apb_rsp.pready && !irq && !trig_out && !axi_req.aw_valid && !axi_req.w_valid &&
      !axi_req.ar_valid;
  endproperty
  a_reset_outputs : assert property (p_reset_outputs);

  // an error response carries zero data
  property p_slverr_data;
    @(posedge clk) disable iff (!rst_ni)
      apb_req.psel && apb_req.penable && apb_rsp.pready && apb_rsp.pslverr |-> apb_rsp.prdata == '0;
  endproperty
  a_slverr_data : assert property (p_slverr_data);

  // the requester keeps its transfer stable until PREADY
  property p_apb_stable;
    @(posedge clk) disable iff (!rst_ni)
      apb_req.psel && apb_req.penable && !apb_rsp.pready |=> apb_req.psel && apb_req.penable &&
      $stable(apb_req.paddr) && $stable(apb_req.pwrite) && $stable(apb_req.pwdata);
  endproperty
  a_apb_stable : assert property (p_apb_stable);

  // capture control
  logic [31:0] ctrl_value;
  bit capture_offset_known;
  longint unsigned capture_offset;
  longint unsigned capture_reference;

  task automatic quiet(input int clocks);
    traffic_e saved;
    saved = traffic;
    traffic = TrafficIdle;
    repeat (clocks) @(posedge clk);
    traffic = saved;
  endtask

  task automatic clear_counters();
    for (int s = 0; s < NumSubch; s++) begin
      apb_write(RegSkidDrops0 + 16'(4 * s), 32'h0);
      apb_write(RegTraceDrops0 + 16'(4 * s), 32'h0);
    end
    apb_write(RegSideDrops, 32'h0);
    apb_write(RegIrqStatus, 32'hFFFF_FFFF);
  endtask

  task automatic begin_capture(input logic [31:0] ctrl);
    traffic_e saved;
    saved = traffic;
    traffic = TrafficIdle;
    repeat (QuietClocks) @(posedge clk);
    clear_counters();
    codec_clear_counters();
    codec_enable(ctrl);
    pd_dpi_sb_reset(sb);
    capture_offset_known = 1'b1;
    capture_offset = offset;
    capture_reference = (8 * cycle + offset) & TsMask;
    pd_dpi_dec_begin(mon_dec, 1, 1, capture_offset);
    pd_dpi_dec_reference(mon_dec, capture_reference);
    monitor_lines = 0;
    open_pending = 1'b0;
    shadow.delete();
    monitor_on = 1'b1;
    log_on = 1'b1;
    ctrl_value = ctrl | codec_bits() | 32'h1;
    apb_write(RegCtrl, ctrl_value);
    repeat (QuietClocks) @(posedge clk);
    traffic = saved;
  endtask

  task automatic finish_monitor(input bit head_open, input bit tail_open);
    int new_errors;
    monitor_on = 1'b0;
    log_on = 1'b0;
    if (open_pending && monitor_lines < monitor_limit) begin
      new_errors = pd_dpi_dec_tail(mon_dec, open_line);
      check(new_errors == 0, $sformatf("decoder: %0d errors in the open line", new_errors));
    end
    new_errors = pd_dpi_dec_finish(mon_dec, int'(head_open), int'(tail_open));
    check(new_errors == 0, $sformatf("scoreboard: %0d errors at the end of the monitored trace", new_errors));
    pd_dpi_dec_report(mon_dec);
  endtask

  // waits until the packer has been idle for a while, so every record of the tap has reached the buffer
  task automatic drain();
    int waited;
    waited = 0;
    repeat (QuietClocks) @(posedge clk);
    // an open refresh run is written by its due time, 65,535 CK after its last member
    if ($test$plusargs("codec") && Cfg.HasCodec) repeat (RunDueClocks) @(posedge clk);
    while (total_clocks - last_activity < 64 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20000, "the packer did not go idle within 20,000 clocks of a quiet tap");
  endtask

  // software stop, returning at the end of capture
  task automatic stop_capture();
    int waited;
    ctrl_value &= ~32'h1;
    apb_write(RegCtrl, ctrl_value);
    waited = 0;
    while (dut.capturing && waited <= StopDrainClocks + 2) begin
      @(posedge clk);
      waited++;
    end
    check(!dut.capturing, $sformatf("capture still on %0d clocks after the software stop", waited));
  endtask

  // software stop once the trace has drained
  task automatic end_capture();
    traffic = TrafficIdle;
    drain();
    stop_capture();
    repeat (QuietClocks) @(posedge clk);
    finish_monitor(1'b0, 1'b0);
  endtask

  function automatic bit open_line_used();
    return open_pending && (open_line != '0);
  endfunction

  // counters and pointers after a software stop
  task automatic check_capture_registers();
    logic [31:0] value;
    longint unsigned lines;
    lines = monitor_lines + (open_line_used() ? 1 : 0);
    expect_reg(RegRecords, 32'(pd_dpi_dec_count(mon_dec, CountRecords)), '1, "RECORDS");
    apb_read(RegWriteLine, value);
    // with the open line empty at the stop, an all-padding end line may or may not be written
    check(value == 32'(lines % BufferLines) ||
            (open_pending && !open_line_used() && value == 32'((lines + 1) % BufferLines)),
          $sformatf("WRITE_LINE reads %0d, expected %0d (%0d closed lines at the packer, open line %s)", value,
                    lines % BufferLines, monitor_lines,
                    open_pending ? (open_line_used() ? "holds records" : "changed to empty") : "not changed"));
    apb_read(RegBlockSeq, value);
    check(value == 32'(pd_dpi_dec_count(mon_dec, CountSeq)) ||
            (lines % LinesPerBlock == 0 && value == 32'(pd_dpi_dec_count(mon_dec, CountSeq) + 1)),
          $sformatf("BLOCK_SEQ reads %0d, the last sync had %0d", value, pd_dpi_dec_count(mon_dec, CountSeq)));
    for (int s = 0; s < NumSubch; s++) begin
      expect_reg(RegSkidDrops0 + 16'(4 * s), 32'(pd_dpi_dec_count(mon_dec, CountSkidLost0 + s)), '1,
                 $sformatf("SKID_DROPS%0d against the skid gap records", s));
      expect_reg(RegTraceDrops0 + 16'(4 * s), 32'(pd_dpi_dec_count(mon_dec, CountTraceLost0 + s)), '1,
                 $sformatf("TRACE_DROPS%0d against the trace FIFO gap records", s));
    end
    apb_read(RegStatus, value);
    check(!value[StatusCapturing], $sformatf("STATUS 0x%08h: still capturing after the stop", value));
    check(value[StatusDone], $sformatf("STATUS 0x%08h: done not set at the end of capture", value));
    codec_check_registers();
  endtask

  // APB readout of the buffer from OLDEST_LINE, decoded and compared with the monitored lines
  task automatic read_buffer(input bit head_open, input bit tail_open, input bit from_capture_start,
                             output longint unsigned lines_read, output longint unsigned first_seq,
                             output longint unsigned first_count);
    logic [31:0] oldest;
    logic [31:0] write_line;
    logic [31:0] records;
    logic [31:0] value;
    logic [31:0] status;
    longint unsigned count;
    longint unsigned seq;
    int new_errors;
    line_t data;
    apb_read(RegOldestLine, oldest);
    apb_read(RegWriteLine, write_line);
    apb_read(RegRecords, records);
    apb_read(RegStatus, status);
    check(oldest % LinesPerBlock == 0, $sformatf("OLDEST_LINE %0d is not the first line of a block", oldest));
    count = (longint'(write_line) - longint'(oldest) + BufferLines) % BufferLines;
    if (count == 0 && records != 0) count = BufferLines;
    $display("[%0t] buffer readout: OLDEST_LINE %0d WRITE_LINE %0d RECORDS %0d STATUS 0x%08h, %0d lines", $time,
             oldest, write_line, records, status, count);
    pd_dpi_dec_begin(buf_dec, int'(from_capture_start), int'(from_capture_start && capture_offset_known),
                     capture_offset);
    if (from_capture_start) pd_dpi_dec_reference(buf_dec, capture_reference);
    apb_write(RegReadLine, oldest);
    seq = 0;
    for (longint unsigned i = 0; i < count; i++) begin
      longint unsigned trace_line;
      for (int w = 0; w < 16; w++) begin
        apb_read(RegLineData0 + 16'(4 * w), value);
        data[32*w+:32] = value;
      end
      if (i % LinesPerBlock == 0) seq = longint'(data[63:32]);
      trace_line = seq * LinesPerBlock + (i % LinesPerBlock);
      if (shadow_on) begin
        if (!shadow.exists(trace_line)) begin
          check(1'b0, $sformatf("buffer line %0d (trace line %0d) was never seen at the packer", i, trace_line));
        end else if (shadow[trace_line] != data) begin
          int word;
          word = 0;
          while (word < 15 && shadow[trace_line][32*word+:32] == data[32*word+:32]) word++;
          check(1'b0, $sformatf("buffer line %0d differs from trace line %0d at the packer: word %0d 0x%08h, packer 0x%08h",
                                (longint'(oldest) + i) % BufferLines, trace_line, word, data[32*word+:32],
                                shadow[trace_line][32*word+:32]));
        end
      end
      if (i == count - 1) new_errors = pd_dpi_dec_tail(buf_dec, data);
      else new_errors = pd_dpi_dec_line(buf_dec, data);
      check(new_errors == 0, $sformatf("readout decoder: %0d errors in buffer line %0d", new_errors, i));
    end
    expect_reg(RegReadLine, 32'((longint'(oldest) + count) % BufferLines), '1, "READ_LINE after the readout");
    new_errors = pd_dpi_dec_finish(buf_dec, int'(head_open), int'(tail_open));
    check(new_errors == 0, $sformatf("readout scoreboard: %0d errors", new_errors));
    pd_dpi_dec_report(buf_dec);
    lines_read = count;
    first_seq = pd_dpi_dec_count(buf_dec, CountFirstSeq);
    first_count = pd_dpi_dec_count(buf_dec, CountFirstCount);
  endtask

  task automatic system_time_load(input longint unsigned value, input bit with_commands);
    load_value = value;
    load_with_commands = with_commands;
    if (with_commands) begin
      force_mask = 8'b1000_1001;
      force_phases = 1;
    end
    load_request = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  task automatic check_time_offset();
    logic [31:0] low;
    logic [31:0] high;
    apb_read(RegTimeOffsetLo, low);
    apb_read(RegTimeOffsetHi, high);
    check({high, low} == offset, $sformatf("TIME_OFFSET reads 0x%016h, expected 0x%016h", {high, low}, offset));
  endtask

  task automatic reset_dut(input int clocks);
    // a falling edge after time zero, so the asynchronous reset does not race the start of the design's processes
    #1;
    rst_ni = 1'b0;
    repeat (clocks) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
  endtask

  function automatic void report_traffic();
    $display("traffic: %0d commands, %0d loads, %0d same-phase pairs, skid peak %0d (model)", logged_commands,
             logged_loads, same_phase_pairs, skid_peak);
    $display("traffic: clocks by commands per subchannel: 5:%0d 6:%0d 7:%0d 8:%0d", clocks_with_burst[5],
             clocks_with_burst[6], clocks_with_burst[7], clocks_with_burst[8]);
  endfunction

  // tests by area
  `include "top/trace.svh"
  `include "top/checker.svh"
  `include "top/trigger.svh"
  `include "top/trigger_cases.svh"
  `include "top/stats.svh"
  `include "top/codec.svh"
  `include "top/latency.svh"
  `include "top/latency_loads.svh"
  `include "top/latency_blocks.svh"
  `include "top/axi.svh"
  `include "top/axi_cases.svh"
  `include "top/boundary.svh"
  `include "top/edges.svh"
  `include "top/codes.svh"
  `include "top/start.svh"
  `include "top/loads_held.svh"
  `include "top/loads_forms.svh"
  `include "top/straddle.svh"
  `include "top/blocks.svh"

  initial begin
    rst_ni = 1'b1;
    apb_req = '0;
    tap = '0;
    systime = '0;
    systime_load = 1'b0;
    trig_in = 1'b0;
    traffic = TrafficIdle;
    density = 0;
    max_per_clock = 5;
    burst_percent = 0;
    full_count = ReleasePerClock;
    outside_percent = 0;
    skid_limit = 0;
    monitor_limit = 64'hFFFF_FFFF_FFFF_FFFF;
    shadow_on = 1'b1;
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 400000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_random";
    sb = pd_dpi_sb_new(NumSubch, TsWidth);
    mon_dec = pd_dpi_dec_new(sb, NumSubch, TsWidth, "monitor");
    buf_dec = pd_dpi_dec_new(sb, NumSubch, TsWidth, "readout");
    if ($test$plusargs("decoder_verbose")) pd_dpi_dec_verbose(mon_dec, 1);
    codec_on = $test$plusargs("codec") && Cfg.HasCodec;
    pd_dpi_dec_codec(mon_dec, int'(codec_on));
    pd_dpi_dec_codec(buf_dec, int'(codec_on));
    $display("test %s: %0d subchannels, %0d ranks, %0d-bit timestamps, %0d KiB buffer", test_name, NumSubch,
             Cfg.NumRanks, TsWidth, Cfg.BufferKiB);

    reset_dut(4);
    case (test_name)
      "top_random": run_random();
      "top_same_phase": run_same_phase();
      "top_bursts": run_bursts();
      "top_overload": run_overload();
      "top_ts_wrap": run_ts_wrap();
      "top_time_load": run_time_load();
      "top_ring_wrap": run_ring_wrap();
      "top_stop_full": run_stop_full();
      "top_trigger": run_trigger();
      "top_reset_mid": run_reset_mid();
      "top_registers": run_registers();
      "top_checker_parse": run_checker_parse();
      "top_stress": run_stress();
      "top_legal": run_legal();
      "top_trig_directed": run_trig_directed();
      "top_trig_latency": run_trig_latency();
      "top_trig_random": run_trig_random();
      "top_trig_reset": run_trig_reset();
      "top_trig_ring_wrap": run_trig_ring_wrap();
      "top_trig_meeting": run_trig_meeting();
      "top_trig_in_flight": run_trig_in_flight();
      "top_trig_timeout_branch": run_trig_timeout_branch();
      "top_trig_soft_seq": run_trig_soft_seq();
      "top_trig_viol_late": run_trig_viol_late();
      "top_trig_step_order": run_trig_step_order();
      "top_viol_latency": run_viol_latency();
      "top_codec_run_viol": run_codec_run_viol();
      "top_viol_latency_loads": run_viol_latency_loads();
      "top_codec_run_load": run_codec_run_load();
      "top_viol_latency_block": run_viol_latency_block();
      "top_boundary_stress": run_boundary_stress();
      "top_stats_windows": run_stats_windows();
      "top_stats_hammer": run_stats_hammer();
      "top_stats_overflow": run_stats_overflow();
      "top_stats_dump_skip": run_stats_dump_skip();
      "top_stats_margin": run_stats_margin();
      "top_stats_absent": run_stats_absent();
      "top_qual_fields": run_qual_fields();
      "top_qual_act": run_qual_act();
      "top_qual_subch": run_qual_subch();
      "top_codec_compression": run_compression();
      "top_codec_blocks": run_codec_blocks();
      "top_codec_runs": run_codec_runs();
      "top_axi_drain": run_axi_drain();
      "top_axi_outstanding": run_axi_outstanding();
      "top_axi_ring_wrap": run_axi_ring_wrap();
      "top_axi_fifo": run_axi_fifo();
      "top_axi_tail": run_axi_tail();
      "top_axi_page": run_axi_page();
      "top_axi_freeze": run_axi_freeze();
      "top_axi_stop_full": run_axi_stop_full();
      "top_axi_error": run_axi_error();
      "top_axi_reset": run_axi_reset();
      "top_axi_backpressure": run_axi_backpressure();
      "top_axi_absent": run_axi_absent();
      "top_axi_bready": run_axi_bready();
      "top_axi_clamped": run_axi_clamped();
      "top_axi_threshold": run_axi_threshold();
      "top_axi_flush_time": run_axi_flush_time();
      "top_axi_stop_held": run_axi_stop_held();
      "top_axi_stop_wait": run_axi_stop_wait();
      "top_time_offset_load": run_time_offset_load();
      "top_restart_backlog": run_restart_backlog();
      "top_stop_drain_overload": run_stop_drain_overload();
      "top_codec_gap_run": run_codec_gap_run();
      "top_codec_load_runs": run_codec_load_runs();
      "top_stats_dump_time": run_stats_dump_time();
      "top_outside_codes": run_outside_codes();
      "top_start_load": run_start_load();
      "top_loads_held": run_loads_held();
      "top_loads_every_clock": run_loads_every_clock();
      "top_forms_held": run_forms_held();
      "top_forms_overload": run_forms_overload();
      "top_straddle_backlog": run_straddle_backlog();
      "top_straddle_postpone": run_straddle_postpone();
      "top_blocks_stop": run_blocks_stop();
      "top_blocks_trigger": run_blocks_trigger();
      "top_blocks_axi_stop": run_blocks_axi_stop();
      "top_blocks_axi_trigger": run_blocks_axi_trigger();
      "top_blocks_axi_fifo": run_blocks_axi_fifo();
      "top_blocks_flush": run_blocks_flush();
      "top_blocks_codec_sync": run_blocks_codec_sync();
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    report_traffic();
    if (stray_lines != 0) $display("note: %0d lines left the packer while the monitor was off", stray_lines);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
