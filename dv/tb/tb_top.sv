module tb_top #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
);
  import pd_pkg::*;
  import pd_tb_pkg::*;
  import pd_host_sched_pkg::*;

  localparam int NumSubch = int'(Cfg.NumSubch);
  localparam int TsWidth = int'(Cfg.TsWidth);
  localparam longint unsigned TsMask = (TsWidth >= 64) ? 64'hFFFF_FFFF_FFFF_FFFF : ((64'd1 << TsWidth) - 64'd1);
  localparam int BufferLines = int'(Cfg.BufferKiB) * 16;
  localparam int BufferBlocks = BufferLines / LinesPerBlock;
  localparam int ReleasePerClock = NumLanes;
  localparam int QuietClocks = 40;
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
  int skid_limit;
  int force_phases;
  bit [7:0] force_mask;
  bit carry [NumSubch];
  bundle_t bundle_queue [$];
  bit load_request;
  longint unsigned load_value;
  bit load_with_commands;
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
    while (total_clocks - last_activity < 64 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20000, "the packer did not go idle within 20,000 clocks of a quiet tap");
  endtask

  // software stop once the trace has drained
  task automatic end_capture();
    traffic = TrafficIdle;
    drain();
    ctrl_value &= ~32'h1;
    apb_write(RegCtrl, ctrl_value);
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

  // tests

  task automatic run_random();
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    traffic = TrafficRandom;
    // two lines a clock carry about ten raw records, so wide builds get a lighter load per subchannel
    density = (NumSubch > 2) ? 440 / NumSubch : 220;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (800 / Shorten) @(posedge clk);
    system_time_load(64'h0000_0123_4567_0000 + longint'($urandom_range(1000)), 1'b0);
    repeat (900 / Shorten) @(posedge clk);
    system_time_load(64'h0000_0000_0010_0000, 1'b1);
    repeat (900 / Shorten) @(posedge clk);
    check_time_offset();
    end_capture();
    check_capture_registers();
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);
    check(pd_dpi_dec_count(buf_dec, CountCommands) == pd_dpi_dec_count(mon_dec, CountCommands),
          "readout and monitor decode different numbers of commands");
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "random traffic under the skid limit produced gaps");
    check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == 2, "expected two time-load records");
  endtask

  task automatic run_same_phase();
    traffic = TrafficSamePhase;
    density = 300;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (2000) @(posedge clk);
    end_capture();
    check_capture_registers();
    check(same_phase_pairs > 1000, $sformatf("only %0d same-phase pairs issued", same_phase_pairs));
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "same-phase traffic produced gaps");
  endtask

  task automatic run_bursts();
    traffic = TrafficBurst;
    density = 150;
    max_per_clock = 4;
    burst_percent = 30;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (3000) @(posedge clk);
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "bursts of five to eight commands produced gaps");
    check(clocks_with_burst[8] > 50 && clocks_with_burst[6] > 50,
          $sformatf("too few burst clocks: %0d with six, %0d with eight", clocks_with_burst[6],
                    clocks_with_burst[8]));
  endtask

  task automatic run_overload();
    logic [31:0] value;
    traffic = TrafficRandom;
    density = (NumSubch > 2) ? 400 / NumSubch : 200;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    apb_write(RegIrqEnable, 32'h0000_0004);
    begin_capture(32'h0);
    repeat (300 / Shorten) @(posedge clk);
    traffic = TrafficOverload;
    skid_limit = 0;
    repeat (600 / Shorten) @(posedge clk);
    traffic = TrafficRandom;
    skid_limit = SkidSafeLimit;
    repeat (300 / Shorten) @(posedge clk);
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountGapLost) > 100,
          $sformatf("overload lost only %0d commands", pd_dpi_dec_count(mon_dec, CountGapLost)));
    apb_read(RegIrqStatus, value);
    check(value[IrqGap], $sformatf("IRQ_STATUS 0x%08h: gap bit not set", value));
    check(irq, "irq_o low with the gap interrupt enabled and pending");
    apb_write(RegIrqStatus, 32'h0000_0004);
    repeat (2) @(posedge clk);
    check(!irq, "irq_o stays high after the gap bit was cleared");
  endtask

  task automatic run_ts_wrap();
    traffic = TrafficRandom;
    density = 250;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (200) @(posedge clk);
    // low 48 bits wrap about 400 clocks later, inside a block
    if (TsWidth > 48) system_time_load(64'h1234_0000_0000_0000 | ((64'h1 << 48) - 64'd3200), 1'b0);
    else system_time_load((64'h1 << 48) - 64'd3200, 1'b0);
    repeat (800) @(posedge clk);
    check_time_offset();
    // the wrap falls between phases of one clock
    system_time_load((64'h1 << 48) - 64'd5, 1'b1);
    repeat (400) @(posedge clk);
    if (TsWidth > 48) begin
      // and the full 64-bit wrap
      system_time_load(64'hFFFF_FFFF_FFFF_FF00, 1'b0);
      repeat (400) @(posedge clk);
    end
    check_time_offset();
    end_capture();
    check_capture_registers();
  endtask

  task automatic run_time_load();
    traffic = TrafficRandom;
    density = 250;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (300) @(posedge clk);
    system_time_load(64'h0000_0000_7000_0000, 1'b1);
    check_time_offset();
    repeat (300) @(posedge clk);
    // two loads in consecutive clocks
    load_value = 64'h0000_0000_0100_0000;
    load_request = 1'b1;
    @(posedge clk);
    load_value = 64'h0000_0000_0200_0000;
    load_request = 1'b1;
    repeat (3) @(posedge clk);
    repeat (300) @(posedge clk);
    // backwards, with bits above TsWidth that a 48-bit build ignores
    system_time_load(64'hDEAD_0000_0000_1000, 1'b1);
    repeat (300) @(posedge clk);
    check_time_offset();
    end_capture();
    check_capture_registers();
    check(pd_dpi_dec_count(mon_dec, CountTimeLoads) == 4,
          $sformatf("%0d time-load records, expected 4", pd_dpi_dec_count(mon_dec, CountTimeLoads)));
  endtask

  task automatic run_ring_wrap();
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    logic [31:0] status;
    logic [31:0] write_line;
    logic [31:0] oldest;
    traffic = TrafficFull;
    full_count = 4;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0000_0010);
    while (monitor_lines < longint'(BufferLines) * 3 / 2 + 37) @(posedge clk);
    end_capture();
    check_capture_registers();
    apb_read(RegStatus, status);
    check(status[StatusWrapped], $sformatf("STATUS 0x%08h: wrapped not set after %0d lines", status, monitor_lines));
    check(!status[StatusTriggered] && !status[StatusFrozen], $sformatf("STATUS 0x%08h: trigger flags set", status));
    apb_read(RegWriteLine, write_line);
    apb_read(RegOldestLine, oldest);
    check(oldest == ((write_line + LinesPerBlock - 1) / LinesPerBlock * LinesPerBlock) % BufferLines,
          $sformatf("OLDEST_LINE %0d is not the block after WRITE_LINE %0d", oldest, write_line));
    check(pd_dpi_dec_count(mon_dec, CountGaps) == 0, "eight records a clock produced gaps");
    read_buffer(1'b1, 1'b0, 1'b0, lines, first_seq, first_count);
    check(first_seq == pd_dpi_dec_count(mon_dec, CountSeq) - BufferBlocks + 1,
          $sformatf("oldest block in the buffer has seq %0d, last block %0d", first_seq,
                    pd_dpi_dec_count(mon_dec, CountSeq)));
  endtask

  task automatic run_stop_full();
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    logic [31:0] value;
    int waited;
    traffic = TrafficFull;
    full_count = 4;
    skid_limit = SkidSafeLimit;
    apb_write(RegIrqEnable, 32'h0000_0002);
    begin_capture(32'h0000_0000);
    waited = 0;
    while (!irq && waited < 4 * BufferLines) begin
      @(posedge clk);
      waited++;
    end
    check(irq, "irq_o not raised by capture done in stop mode");
    repeat (200) @(posedge clk);
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);
    apb_read(RegStatus, value);
    check(value[StatusDone] && !value[StatusCapturing] && !value[StatusWrapped],
          $sformatf("STATUS 0x%08h after the buffer filled in stop mode", value));
    apb_read(RegIrqStatus, value);
    check(value[IrqDone], $sformatf("IRQ_STATUS 0x%08h: capture-done bit not set", value));
    expect_reg(RegOldestLine, 32'h0, '1, "OLDEST_LINE in stop mode");
    read_buffer(1'b0, 1'b1, 1'b1, lines, first_seq, first_count);
    check(lines == BufferLines, $sformatf("stop mode kept %0d lines, the buffer has %0d", lines, BufferLines));
    check(pd_dpi_dec_count(buf_dec, CountGaps) == 0, "eight records a clock produced gaps");
    expect_reg(RegRecords, 32'(pd_dpi_dec_count(buf_dec, CountRecords)), '1, "RECORDS after the buffer filled");
    apb_write(RegIrqStatus, 32'h0000_0002);
    repeat (2) @(posedge clk);
    check(!irq, "irq_o stays high after capture done was cleared");
  endtask

  task automatic run_trigger();
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    longint unsigned trigger_cycle;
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
    depth = 2000;
    traffic = TrafficRandom;
    density = 500;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    apb_write(RegPretrigDepth, 32'(depth));
    apb_write(RegIrqEnable, 32'h0000_0002);
    // ignored while capture is off
    apb_write(RegSwTrigger, 32'h1);
    expect_reg(RegStatus, 32'h0, 32'h0000_0002, "STATUS.triggered after a trigger with capture off");
    begin_capture(32'h0000_0010);
    while (monitor_lines < longint'(BufferLines) + 700) @(posedge clk);
    apb_read(RegStatus, value);
    check(value[StatusWrapped] && !value[StatusTriggered], $sformatf("STATUS 0x%08h before the trigger", value));

    // the trigger clock has commands at phases 0 and 7
    force_mask = 8'b1000_0001;
    force_phases = 8;
    repeat (2) @(posedge clk);
    apb_write(RegSwTrigger, 32'h1);
    trigger_cycle = apb_done_cycle;
    pd_dpi_sb_trigger(sb, 8 * trigger_cycle, (8 * trigger_cycle + offset) & TsMask, 0);
    @(posedge clk);
    check(occupancy_cycle[trigger_cycle % 64] == trigger_cycle && occupancy_ring[trigger_cycle % 64][7] &&
            occupancy_ring[trigger_cycle % 64][0],
          $sformatf("trigger clock %0d lacks commands at phases 0 and 7", trigger_cycle));
    waited = 0;
    while (!irq && waited < 8 * BufferLines) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);

    // the trigger record as the packer wrote it
    found = 0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindTrigger && found == 0) begin
        found = 1;
        trig_index = index;
        trig_line = line;
      end
    end
    check(found == 1, "no trigger record in the monitored trace");
    check(irq, "irq_o not raised by capture done after the trigger");
    apb_read(RegStatus, value);
    check(value[StatusTriggered] && value[StatusFrozen] && value[StatusDone] && !value[StatusCapturing],
          $sformatf("STATUS 0x%08h after the freeze", value));
    apb_read(RegIrqStatus, value);
    check(value[IrqTrigger] && value[IrqDone], $sformatf("IRQ_STATUS 0x%08h after the freeze", value));
    check_freeze(trig_index, trig_line, depth, oldest_at_trigger, target_block);
    read_buffer(1'b1, 1'b1, 1'b0, lines, first_seq, first_count);
    check(trig_index - first_count >= depth,
          $sformatf("frozen buffer holds %0d records before the trigger, PRETRIG_DEPTH is %0d",
                    trig_index - first_count, depth));
    check(first_seq == target_block, $sformatf("frozen buffer starts at block %0d, expected %0d", first_seq,
                                               target_block));
    check(pd_dpi_dec_count(buf_dec, CountTriggers) == 1, "the frozen buffer lacks the trigger record");
    apb_write(RegIrqStatus, 32'h0000_0003);
    repeat (2) @(posedge clk);
    check(!irq, "irq_o stays high after the trigger and done bits were cleared");
  endtask

  // trigger registers of a frozen buffer, and the block at which the freeze keeps the pre-trigger records
  task automatic check_freeze(input longint unsigned trig_index, input longint unsigned trig_line,
                              input longint unsigned depth, output longint unsigned oldest_at_trigger,
                              output longint unsigned target_block);
    expect_reg(RegTrigCount, 32'(trig_index), '1, "TRIG_COUNT");
    expect_reg(RegTrigLine, 32'(trig_line % BufferLines), '1, "TRIG_LINE");
    // the freeze keeps the pre-trigger records and stops just before their block
    oldest_at_trigger = (trig_line / LinesPerBlock >= BufferBlocks) ? trig_line / LinesPerBlock - BufferBlocks + 1 : 0;
    if (trig_index >= depth && trig_index - depth >= longint'(pd_dpi_dec_block_count(mon_dec, oldest_at_trigger))) begin
      target_block = longint'(pd_dpi_dec_block_of(mon_dec, trig_index - depth));
    end else begin
      target_block = oldest_at_trigger;
    end
    expect_reg(RegOldestLine, 32'((target_block * LinesPerBlock) % BufferLines), '1,
               "OLDEST_LINE after the freeze (block of the first pre-trigger record)");
    expect_reg(RegWriteLine, 32'((target_block * LinesPerBlock) % BufferLines), '1,
               "WRITE_LINE after the freeze (just before that block)");
  endtask

  task automatic run_reset_mid();
    logic [31:0] early_value;
    longint unsigned first_value;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    bundle_t first;
    traffic = TrafficRandom;
    density = 300;
    max_per_clock = 5;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0);
    repeat (700) @(posedge clk);

    // asynchronous assertion between edges, tap still driven
    #3;
    rst_ni = 1'b0;
    monitor_on = 1'b0;
    log_on = 1'b0;
    finish_monitor(1'b0, 1'b1);
    repeat (5) @(posedge clk);

    // the first clock after reset: a CTRL write, a tap command on each subchannel and a load
    #1;
    pd_dpi_sb_reset(sb);
    pd_dpi_dec_begin(mon_dec, 1, 0, 0);
    pd_dpi_dec_reference(mon_dec, 0);
    capture_offset_known = 1'b0;
    capture_offset = 0;
    capture_reference = 0;
    monitor_lines = 0;
    open_pending = 1'b0;
    shadow.delete();
    first = '0;
    for (int s = 0; s < NumSubch; s++) begin
      first[s][0] = make_slot(CmdPrePb);
      first[s][5] = make_slot(CmdRefAb);
    end
    bundle_queue.delete();
    bundle_queue.push_back(first);
    first_value = 64'h0000_0000_00C0_0000;
    load_value = first_value;
    load_request = 1'b1;
    monitor_on = 1'b1;
    log_on = 1'b1;
    log_optional = 1'b1;
    @(posedge clk);
    rst_ni <= 1'b1;
    ctrl_value = codec_bits() | 32'h1;
    apb_write(RegCtrl, ctrl_value);
    log_optional = 1'b0;
    repeat (3) @(posedge clk);
    check(offset == first_value, "testbench offset after the first-clock load");
    expect_reg(RegId, IdValue, '1, "ID after reset");
    expect_reg(RegCtrl, codec_bits() | 32'h1, 32'h3F, "CTRL after the first-clock write");
    expect_reg(RegStatus, 32'h1, 32'h1F, "STATUS after the first-clock write");
    check_time_offset();
    repeat (500) @(posedge clk);
    end_capture();
    check_capture_registers();
    read_buffer(1'b0, 1'b0, 1'b1, lines, first_seq, first_count);

    // a reset with a read already in its setup phase, taken in the first clock after reset
    apb_write(RegPretrigDepth, 32'h55);
    #3;
    rst_ni = 1'b0;
    fork
      apb_read(RegPretrigDepth, early_value);
    join_none
    repeat (4) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    while (apb_busy) @(posedge clk);
    check(early_value == 32'h0, $sformatf("read set up during reset returned 0x%08h, PRETRIG_DEPTH resets to zero",
                                          early_value));
    expect_reg(RegId, IdValue, '1, "ID after the second reset");
  endtask

  task automatic run_registers();
    logic [31:0] value;
    bit slverr;
    logic [31:0] feature0;
    logic [31:0] feature1;
    feature0 = 32'(Cfg.NumSubch - 1) | (32'(Cfg.NumRanks - 1) << 4) | (32'(Cfg.NumBankGroups - 1) << 8) |
               (32'(Cfg.NumBanksPerGroup == 4) << 11) | (32'(Cfg.TsWidth) << 12) |
               (32'(Cfg.TrigStates - 1) << 19) | (32'(Cfg.TrigComparators - 1) << 23) |
               (32'(Cfg.HasCodec) << 28) | (32'(Cfg.HasChecker) << 29) | (32'(Cfg.HasStats) << 30) |
               (32'(Cfg.HasAxiDrain) << 31);
    feature1 = 32'(Cfg.TopK) | (32'(Cfg.VictimDepth) << 7) | (32'(Cfg.BufferKiB) << 11) |
               (32'(Cfg.AxiDataWidth / 256) << 22) | (32'(NumLanes) << 24);
    expect_reg(RegId, IdValue, '1, "ID");
    expect_reg(RegFeature0, feature0, '1, "FEATURE0");
    expect_reg(RegFeature1, feature1, '1, "FEATURE1");
    expect_reg(RegCtrl, 32'h0, '1, "CTRL reset value");
    expect_reg(RegStatus, 32'h0, '1, "STATUS reset value");
    expect_reg(RegRecords, 32'h0, '1, "RECORDS reset value");
    expect_reg(RegTimeOffsetLo, 32'h0, '1, "TIME_OFFSET_LO reset value");
    // checker registers read as zero in a build without the checker
    expect_reg(RegRuleEnableLo, Cfg.HasChecker ? 32'hFFFF_FFFF : 32'h0, '1, "RULE_ENABLE_LO reset value");
    expect_reg(RegRuleEnableHi, Cfg.HasChecker ? 32'h0000_07FF : 32'h0, '1, "RULE_ENABLE_HI reset value");
    expect_reg(RegMarginMaskLo, Cfg.HasChecker ? 32'hFFFF_FFFF : 32'h0, '1, "MARGIN_MASK_LO reset value");
    expect_reg(RegMarginMaskHi, Cfg.HasChecker ? 32'h0000_07FF : 32'h0, '1, "MARGIN_MASK_HI reset value");
    for (int n = 0; n < NumTimingRegs; n += 7) begin
      expect_reg(RegTiming0 + 16'(4 * n), 32'h0, '1, $sformatf("TIMING%0d reset value", n));
      apb_write(RegTiming0 + 16'(4 * n), 32'hABCD_0000 | 32'(n * 37));
      expect_reg(RegTiming0 + 16'(4 * n), Cfg.HasChecker ? 32'(n * 37) : 32'h0, '1,
                 $sformatf("TIMING%0d keeps 16 bits", n));
    end
    apb_write(RegPretrigDepth, 32'hFF12_3456);
    expect_reg(RegPretrigDepth, 32'h0012_3456, '1, "PRETRIG_DEPTH keeps 24 bits");
    apb_write(RegIrqEnable, 32'hFFFF_FFFF);
    expect_reg(RegIrqEnable, 32'h0000_007F, '1, "IRQ_ENABLE keeps its seven bits");
    check(!irq, "irq_o high with no status bit set");
    apb_write(RegIrqEnable, 32'h0);
    expect_reg(RegSwTrigger, 32'h0, '1, "SW_TRIGGER reads zero");
    apb_transfer(1'b0, 16'h0FF0, '0, value, slverr);
    check(slverr && value == 0, $sformatf("read of an empty address: PSLVERR %0d data 0x%08h", slverr, value));
    apb_transfer(1'b1, 16'h0FF0, 32'h1234_5678, value, slverr);
    check(slverr, "write to an empty address completes without PSLVERR");
    apb_transfer(1'b0, 16'h000C, '0, value, slverr);
    check(slverr && value == 0, $sformatf("read of 0x000C: PSLVERR %0d data 0x%08h", slverr, value));
    apb_write(RegCtrl, 32'h0000_0001);
    apb_write(RegCtrl, 32'h0000_0003);
    expect_reg(RegCtrl, 32'h0000_0001, 32'h0000_0003, "CTRL codec bit written while capturing");
    apb_write(RegCtrl, 32'h0000_0000);
    repeat (20) @(posedge clk);
  endtask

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
  // raises trig_o at the edge that ends clock n + 5, so the testbench, which reads trig_o at each edge before
  // the design updates it, sees it high at the edge that ends clock n + 6.
  localparam int StepLag = 2;
  localparam int TrigOutLag = 6;
  localparam int TrigOutSpec = StepLag + TrigOutLag - 1;

  typedef struct {
    int source;
    int state;
    int branch;
    int target;
    int where;
    longint unsigned ts;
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

  always @(posedge clk) begin
    if (!rst_ni) begin
      for (int i = 0; i <= StepLag; i++) trig_pending[i].valid = 1'b0;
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
    slot_itime = 8 * tap_clock + 7;
    pd_dpi_trig_step_begin(trig_model, step, int'(pending.trig_in), slot_itime, (slot_itime + pending.offset) & TsMask);
    for (int s = 0; s < NumSubch; s++) begin
      for (int p = 0; p < 8; p++) begin
        if (pending.tap[s][p].valid) begin
          longint unsigned itime;
          longint unsigned violations;
          itime = 8 * tap_clock + longint'(p);
          violations = trig_violations.exists(8 * itime + s) ? trig_violations[8*itime+s] : 0;
          pd_dpi_trig_command(trig_model, s, int'(pending.tap[s][p].cmd), int'(pending.tap[s][p].ap),
                              int'(pending.tap[s][p].rank), int'(pending.tap[s][p].bg), int'(pending.tap[s][p].bank),
                              int'(pending.tap[s][p].addr), itime, (itime + pending.offset) & TsMask, violations);
        end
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
                                ts: ts, tap_clock: tap_clock});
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
    int matched;
    matched = 0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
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

    // the counter factor of the first three armed steps sees the count from before the arming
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
    programs = (NumSubch > 2) ? 3 : 6;
    for (int round = 0; round < programs; round++) begin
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
    depth = 12000;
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
    while (monitor_lines < longint'(BufferLines) + 200) @(posedge clk);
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

  // statistics against the hot-row, top-k and timing models

  import "DPI-C" function chandle pd_dpi_hotrow_new(input int entries);
  import "DPI-C" function void pd_dpi_hotrow_clear(input chandle hot_table);
  import "DPI-C" function int pd_dpi_hotrow_act(input chandle hot_table, input int key);
  import "DPI-C" function int pd_dpi_hotrow_get(input chandle hot_table, input int index, output int key,
                                                output int count, output int error);
  import "DPI-C" function chandle pd_dpi_topk_new(input int k, input int victim_depth);
  import "DPI-C" function void pd_dpi_topk_clear(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_clock(input chandle buffer, input int valid, input longint value,
                                                input longint unsigned tag, input int freeze, input int clear);
  import "DPI-C" function int pd_dpi_topk_ready(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_inexact(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_count(input chandle buffer);
  import "DPI-C" function void pd_dpi_topk_get(input chandle buffer, input int index, output longint value,
                                               output longint unsigned tag);
  import "DPI-C" function int pd_dpi_topk_exact_count(input chandle buffer);
  import "DPI-C" function void pd_dpi_topk_exact_get(input chandle buffer, input int index, output longint value,
                                                     output longint unsigned tag);

  localparam logic [15:0] StatsBase = 16'h3000;
  localparam int StatsCmd = 'h000;
  localparam int StatsStatus = 'h004;
  localparam int StatsWindow = 'h008;
  localparam int StatsWindowCount = 'h00C;
  localparam int StatsDumpSkips = 'h010;
  localparam int StatsMarginBusy = 'h014;
  localparam int StatsMarginMissed = 'h018;
  localparam int StatsHotrowBusy = 'h01C;
  localparam int StatsMarginFill = 'h020;
  localparam int StatsHotrowFill = 'h024;
  localparam int StatsActDrops0 = 'h040;
  localparam int StatsMarginTopk = 'h400;
  localparam int StatsHotrowTopk = 'h600;
  localparam int KindHotrow = 'h16;
  localparam int KindTopk = 'h17;
  localparam int CountHotrows = 34;
  localparam int CountTopks = 35;
  localparam int IrqWindow = 4;
  localparam int TopK = int'(Cfg.TopK);
  localparam int HotEntries = 64;
  localparam int ActQueueDepth = 8;
  // the lane-to-queue latency is not specified, so every tap-to-queue delay in this range is tried
  localparam int ArrivalMin = 2;
  localparam int ArrivalMax = 10;
  localparam longint unsigned CountLimit = 64'hFF_FFFF;

  typedef struct {
    longint unsigned tap_clock;
    int subch;
    int key;
  } stats_act_t;

  typedef struct {
    int subch;
    int index;
    int key;
    int count;
    bit inexact;
  } hot_entry_t;

  typedef struct {
    longint value;
    longint unsigned tag;
  } topk_pair_t;

  typedef struct {
    longint unsigned first_clock;
    hot_entry_t entries[$];
    topk_pair_t report[$];
    int fill;
    bit inexact;
  } hot_dump_t;

  typedef struct {
    topk_pair_t report[$];
    int fill;
    bit inexact;
  } margin_report_t;

  bit stats_log_on;
  stats_act_t stats_acts [$];
  longint unsigned stats_start;
  longint unsigned stats_window;
  int stats_max_acts;
  int stats_hot_percent;
  int stats_pool;
  int stats_hammer_percent;
  int stats_hammer_key [NumSubch];
  int stats_burst_subch;
  int stats_best_arrival;
  chandle stats_topk_model;
  chandle stats_table;
  int stats_tm = -1;
  bit stats_margin_on;
  topk_pair_t stats_samples [$];
  longint unsigned stats_sample_clock [$];

  function automatic int stats_key(int rank, int group, int bank, int row);
    return (rank << 23) | (group << 20) | (bank << 18) | (row & 'h3FFFF);
  endfunction

  // a key from a pool index, spread over every rank, bank group and bank of the build
  function automatic int stats_pool_key(int subch, int index);
    int banks;
    int flat;
    banks = int'(Cfg.NumRanks * Cfg.NumBankGroups * Cfg.NumBanksPerGroup);
    flat = (index * 7 + subch * 3) % banks;
    return stats_key(flat / int'(Cfg.NumBankGroups * Cfg.NumBanksPerGroup),
                     (flat / int'(Cfg.NumBanksPerGroup)) % int'(Cfg.NumBankGroups), flat % int'(Cfg.NumBanksPerGroup),
                     'h100 + 17 * index + subch);
  endfunction

  function automatic int stats_pick_key(int subch);
    if (stats_hammer_percent > 0 && $urandom_range(99) < stats_hammer_percent) return stats_hammer_key[subch];
    if ($urandom_range(99) < stats_hot_percent) return stats_pool_key(subch, $urandom_range(5));
    return stats_pool_key(subch, $urandom_range(stats_pool - 1));
  endfunction

  // up to four ACTs a clock on each subchannel, at even phases so the second CK of each stays empty
  function automatic bundle_t stats_bundle();
    bundle_t bundle;
    bundle = '0;
    for (int s = 0; s < NumSubch; s++) begin
      int count;
      count = (s == stats_burst_subch) ? 4 : $urandom_range(stats_max_acts);
      for (int i = 0; i < count; i++) begin
        int key;
        key = stats_pick_key(s);
        bundle[s][2*i] = '0;
        bundle[s][2*i].valid = 1'b1;
        bundle[s][2*i].cmd = pd_cmd_e'(CmdAct);
        bundle[s][2*i].rank = pd_rank_t'(key >> 23);
        bundle[s][2*i].bg = pd_bg_t'((key >> 20) & 7);
        bundle[s][2*i].bank = pd_bank_t'((key >> 18) & 3);
        bundle[s][2*i].addr = pd_addr_t'(key & 'h3FFFF);
      end
    end
    return bundle;
  endfunction

  task automatic stats_traffic(input int clocks);
    repeat (clocks) begin
      @(negedge clk);
      bundle_queue.push_back(stats_bundle());
    end
    @(negedge clk);
  endtask

  task automatic stats_traffic_until(input longint unsigned last_clock);
    while (cycle < last_clock) begin
      @(negedge clk);
      bundle_queue.push_back(stats_bundle());
    end
  endtask

  // the ACTs of stats_bundle topped up with one-CK commands to five a clock, which the record lanes take at once
  function automatic bundle_t stats_fill_bundle();
    bundle_t bundle;
    bundle = stats_bundle();
    for (int s = 0; s < NumSubch; s++) begin
      int p;
      int count;
      p = 0;
      count = 0;
      while (p < 8 && bundle[s][p].valid) begin
        p += 2;
        count++;
      end
      while (count < 5 && p < 8) begin
        bundle[s][p] = make_slot(random_one_ck());
        p++;
        count++;
      end
    end
    return bundle;
  endfunction

  // every ACT at the tap, and the timing model's margin sample of each clock
  always @(posedge clk) begin
    if (rst_ni && stats_log_on) begin
      for (int s = 0; s < NumSubch; s++) begin
        for (int p = 0; p < 8; p++) begin
          if (tap[s][p].valid && int'(tap[s][p].cmd) == CmdAct) begin
            stats_acts.push_back('{tap_clock: cycle, subch: s,
                                   key: stats_key(int'(tap[s][p].rank), int'(tap[s][p].bg), int'(tap[s][p].bank),
                                                  int'(tap[s][p].addr))});
          end
        end
      end
    end
    if (rst_ni && stats_tm >= 0) stats_margin_clock();
  end

  function automatic void stats_margin_clock();
    longint unsigned base;
    int margin;
    int rule;
    int subch;
    int rank;
    int group;
    int bank;
    int ties;
    longint ts;
    base = 8 * cycle;
    tm_feed_clock(stats_tm, base);
    if (pd_checker_model_pkg::pdtm_margin_sample(stats_tm, margin, rule, subch, rank, group, bank, ts, ties) != 0 &&
        stats_margin_on) begin
      stats_samples.push_back('{value: longint'(margin),
                                tag: longint'((rule << 12) | (subch << 9) | (rank << 5) | (group << 2) | bank)});
      stats_sample_clock.push_back(cycle);
    end
  endfunction

  task automatic stats_write(input int address, input logic [31:0] value);
    apb_write(StatsBase + 16'(address), value);
  endtask

  task automatic stats_read(input int address, output logic [31:0] value);
    apb_read(StatsBase + 16'(address), value);
  endtask

  task automatic stats_expect(input int address, input logic [31:0] expected, input string name);
    expect_reg(StatsBase + 16'(address), expected, '1, name);
  endtask

  // capture with the statistics on; the first window starts in the clock after the CTRL write
  task automatic stats_begin(input logic [31:0] ctrl, input int window);
    stats_acts.delete();
    stats_samples.delete();
    stats_sample_clock.delete();
    stats_burst_subch = -1;
    stats_window = longint'(window);
    stats_write(StatsWindow, 32'(window));
    stats_expect(StatsWindow, 32'(window), "WINDOW");
    for (int s = 0; s < 8; s++) stats_write(StatsActDrops0 + 4 * s, 32'h0);
    stats_write(StatsDumpSkips, 32'h0);
    stats_write(StatsMarginMissed, 32'h0);
    stats_write(StatsMarginBusy, 32'h0);
    stats_write(StatsHotrowBusy, 32'h0);
    stats_log_on = 1'b1;
    begin_capture(ctrl | (32'h1 << CtrlStats));
    stats_start = apb_done_cycle + 1;
  endtask

  function automatic longint unsigned stats_closes(longint unsigned now);
    return (now + 1 > stats_start) ? (now + 1 - stats_start) / stats_window : 0;
  endfunction

  // waits until the clock after the close of window n and the dump's worst case
  task automatic stats_wait_close(input longint unsigned window_index, input int extra);
    while (cycle < stats_start + (window_index + 1) * stats_window + longint'(extra)) @(posedge clk);
  endtask

  function automatic void stats_new_dump(output hot_dump_t dump, input longint unsigned first_clock);
    dump.first_clock = first_clock;
    dump.entries.delete();
    dump.report.delete();
    dump.fill = 0;
    dump.inexact = 1'b0;
  endfunction

  // hot-row and top-k records of the monitored trace, cut into dumps and margin reports
  task automatic stats_collect(output hot_dump_t dumps[$], output margin_report_t margins[$]);
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    bit in_dump;
    bit in_margin;
    hot_dump_t dump;
    margin_report_t margin;
    dumps.delete();
    margins.delete();
    in_dump = 1'b0;
    in_margin = 1'b0;
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == KindHotrow) begin
        hot_entry_t entry;
        if (!in_dump || dump.report.size() > 0) begin
          if (in_dump) dumps.push_back(dump);
          stats_new_dump(dump, field_c / 8);
          in_dump = 1'b1;
        end
        entry.subch = subch;
        entry.index = int'(field_a[7:0]);
        entry.inexact = field_a[8];
        entry.key = stats_key(int'(field_a[23:16]), int'(field_a[31:24]), int'(field_a[39:32]), int'(field_b[17:0]));
        entry.count = int'(field_b[63:32]);
        dump.entries.push_back(entry);
      end else if (kind == KindTopk && field_a[0]) begin
        if (!in_dump || (dump.report.size() > 0 && field_a[15:8] == 0)) begin
          if (in_dump) dumps.push_back(dump);
          stats_new_dump(dump, field_c / 8);
          in_dump = 1'b1;
        end
        check(field_a[15:8] == 8'(dump.report.size()),
              $sformatf("hot-row top-k record at position %0d, expected %0d", field_a[15:8], dump.report.size()));
        dump.fill = int'(field_a[23:16]);
        dump.inexact = field_a[1];
        dump.report.push_back('{value: longint'(field_b), tag: field_a[63:32]});
      end else if (kind == KindTopk) begin
        if (!in_margin || field_a[15:8] == 0) begin
          if (in_margin) margins.push_back(margin);
          margin.report.delete();
          margin.fill = 0;
          margin.inexact = 1'b0;
          in_margin = 1'b1;
        end
        check(field_a[15:8] == 8'(margin.report.size()),
              $sformatf("margin top-k record at position %0d, expected %0d", field_a[15:8], margin.report.size()));
        margin.fill = int'(field_a[23:16]);
        margin.inexact = field_a[1];
        margin.report.push_back('{value: longint'(field_b), tag: field_a[63:32]});
      end
    end
    if (in_dump) dumps.push_back(dump);
    if (in_margin) margins.push_back(margin);
    foreach (dumps[d]) begin
      check(dumps[d].report.size() == dumps[d].fill,
            $sformatf("dump %0d: %0d hot-row top-k records for a report of %0d", d, dumps[d].report.size(),
                      dumps[d].fill));
    end
  endtask

  // the model's top-k of a pair stream taken one pair a clock and then frozen; returns the exact top-k
  function automatic void stats_exact_topk(input topk_pair_t pairs[$], output topk_pair_t exact[$],
                                           output bit inexact);
    int guard;
    if (stats_topk_model == null) stats_topk_model = pd_dpi_topk_new(TopK, int'(Cfg.VictimDepth));
    pd_dpi_topk_clear(stats_topk_model);
    foreach (pairs[i]) void'(pd_dpi_topk_clock(stats_topk_model, 1, pairs[i].value, pairs[i].tag, 0, 0));
    void'(pd_dpi_topk_clock(stats_topk_model, 0, 0, 0, 1, 0));
    guard = 0;
    while (pd_dpi_topk_ready(stats_topk_model) == 0 && guard < 1000) begin
      void'(pd_dpi_topk_clock(stats_topk_model, 0, 0, 0, 0, 0));
      guard++;
    end
    inexact = pd_dpi_topk_inexact(stats_topk_model) != 0;
    exact.delete();
    for (int i = 0; i < pd_dpi_topk_exact_count(stats_topk_model); i++) begin
      topk_pair_t pair;
      pd_dpi_topk_exact_get(stats_topk_model, i, pair.value, pair.tag);
      exact.push_back(pair);
    end
    // the ordered buffer's own report must agree with the exact list while nothing is busy
    if (!inexact) begin
      check(pd_dpi_topk_count(stats_topk_model) == exact.size(), "top-k model: report and exact list differ in size");
    end
  endfunction

  function automatic bit stats_report_equal(topk_pair_t report[$], topk_pair_t exact[$], string what);
    if (report.size() != exact.size()) begin
      check(1'b0, $sformatf("%s: %0d entries, model's exact top-k %0d", what, report.size(), exact.size()));
      return 1'b0;
    end
    foreach (report[i]) begin
      if (report[i].value != exact[i].value || report[i].tag != exact[i].tag) begin
        check(1'b0, $sformatf("%s: entry %0d value %0d tag 0x%0h, model %0d tag 0x%0h", what, i, report[i].value,
                              report[i].tag, exact[i].value, exact[i].tag));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // expected dump of every closed window for one tap-to-queue delay; refusals do not depend on it
  function automatic void stats_model_windows(input int arrival, input int windows, output hot_entry_t expected[][$],
                                              output longint unsigned refused[NumSubch], output bit inexact[][NumSubch]);
    expected = new[windows];
    inexact = new[windows];
    for (int w = 0; w < windows; w++) begin
      for (int s = 0; s < NumSubch; s++) inexact[w][s] = 1'b0;
    end
    if (stats_table == null) stats_table = pd_dpi_hotrow_new(HotEntries);
    for (int s = 0; s < NumSubch; s++) begin
      int queue_keys [$];
      int next;
      int table_window;
      longint unsigned clock;
      stats_act_t acts [$];
      acts = stats_acts.find(item) with (item.subch == s);
      refused[s] = 0;
      next = 0;
      table_window = -1;
      clock = (acts.size() > 0) ? acts[0].tap_clock + longint'(arrival) : 0;
      while (next < acts.size() || queue_keys.size() > 0) begin
        int held;
        int taken;
        int accepted;
        held = queue_keys.size();
        taken = (held < 2) ? held : 2;
        for (int i = 0; i < taken; i++) begin
          int key;
          longint w;
          key = queue_keys.pop_front();
          w = (clock >= stats_start) ? longint'((clock - stats_start) / stats_window) : -1;
          if (w >= 0 && w < windows) begin
            if (w != table_window) begin
              if (table_window >= 0) stats_table_dump(s, table_window, expected);
              pd_dpi_hotrow_clear(stats_table);
              table_window = int'(w);
            end
            void'(pd_dpi_hotrow_act(stats_table, key));
          end
        end
        accepted = 0;
        while (next < acts.size() && acts[next].tap_clock + longint'(arrival) == clock) begin
          if (held + accepted >= ActQueueDepth) begin
            longint w;
            refused[s]++;
            w = (clock >= stats_start) ? longint'((clock - stats_start) / stats_window) : -1;
            if (w >= 0 && w < windows) inexact[w][s] = 1'b1;
          end else begin
            queue_keys.push_back(acts[next].key);
            accepted++;
          end
          next++;
        end
        clock++;
        if (queue_keys.size() == 0 && next < acts.size()) clock = acts[next].tap_clock + longint'(arrival);
      end
      if (table_window >= 0) stats_table_dump(s, table_window, expected);
    end
  endfunction

  function automatic void stats_table_dump(input int subch, input int window, inout hot_entry_t expected[][$]);
    for (int i = 0; i < HotEntries; i++) begin
      int key;
      int count;
      int error;
      if (pd_dpi_hotrow_get(stats_table, i, key, count, error) != 0 && count > 0) begin
        expected[window].push_back('{subch: subch, index: i, key: key, count: count, inexact: 1'b0});
      end
    end
  endfunction

  function automatic int stats_dump_mismatches(hot_entry_t got[$], hot_entry_t expected[$], bit inexact[NumSubch],
                                               bit report, string what);
    int errors_found;
    errors_found = 0;
    for (int i = 0; i < got.size() || i < expected.size(); i++) begin
      string text;
      text = "";
      if (i >= got.size()) begin
        text = $sformatf("missing subchannel %0d entry %0d key 0x%07h count %0d", expected[i].subch, expected[i].index,
                         expected[i].key, expected[i].count);
      end else if (i >= expected.size()) begin
        text = $sformatf("extra subchannel %0d entry %0d key 0x%07h count %0d", got[i].subch, got[i].index,
                         got[i].key, got[i].count);
      end else if (got[i].subch != expected[i].subch || got[i].index != expected[i].index ||
                   got[i].key != expected[i].key || got[i].count != expected[i].count ||
                   got[i].inexact != inexact[expected[i].subch]) begin
        text = $sformatf("subchannel %0d entry %0d key 0x%07h count %0d inexact %0d, model subchannel %0d entry %0d key 0x%07h count %0d inexact %0d",
                         got[i].subch, got[i].index, got[i].key, got[i].count, got[i].inexact, expected[i].subch,
                         expected[i].index, expected[i].key, expected[i].count, inexact[expected[i].subch]);
      end
      if (text != "") begin
        errors_found++;
        if (report && errors_found <= 8) check(1'b0, {what, ": ", text});
      end
    end
    if (report && errors_found > 0) check(1'b0, $sformatf("%s: %0d hot-row records differ from the model", what,
                                                        errors_found));
    return errors_found;
  endfunction

  // every dump of the trace against the hot-row model and its top-k report against the exact top-k
  task automatic stats_check_dumps(input hot_dump_t dumps[$], input int windows, input bit skipped[],
                                   output hot_dump_t last_dump);
    hot_entry_t expected [][$];
    bit inexact [][NumSubch];
    longint unsigned refused [NumSubch];
    int best;
    int best_errors;
    int dumped_windows [$];
    for (int w = 0; w < windows; w++) begin
      if (!skipped[w]) dumped_windows.push_back(w);
    end
    best = -1;
    best_errors = 1 << 30;
    for (int arrival = ArrivalMin; arrival <= ArrivalMax; arrival++) begin
      int total;
      int d;
      stats_model_windows(arrival, windows, expected, refused, inexact);
      total = 0;
      d = 0;
      foreach (dumped_windows[i]) begin
        int w;
        hot_entry_t got [$];
        w = dumped_windows[i];
        if (expected[w].size() == 0) continue;
        if (d < dumps.size()) got = dumps[d].entries;
        total += stats_dump_mismatches(got, expected[w], inexact[w], 1'b0, "");
        d++;
      end
      if (d != dumps.size()) total += 1000;
      if (total < best_errors) begin
        best_errors = total;
        best = arrival;
      end
    end
    stats_best_arrival = best;
    stats_model_windows(best, windows, expected, refused, inexact);
    $display("statistics: %0d windows closed, %0d dumps in the trace, tap-to-queue delay %0d clocks fits best with %0d differences",
             windows, dumps.size(), best, best_errors);
    begin
      int d;
      d = 0;
      foreach (dumped_windows[i]) begin
        int w;
        hot_entry_t got [$];
        topk_pair_t pairs [$];
        topk_pair_t exact [$];
        bit model_inexact;
        w = dumped_windows[i];
        if (expected[w].size() == 0) continue;
        if (d >= dumps.size()) begin
          check(1'b0, $sformatf("window %0d: no dump in the trace, the model has %0d entries", w, expected[w].size()));
          continue;
        end
        void'(stats_dump_mismatches(dumps[d].entries, expected[w], inexact[w], 1'b1, $sformatf("window %0d dump", w)));
        check(dumps[d].first_clock > stats_start + (longint'(w) + 1) * stats_window - 1,
              $sformatf("window %0d: dump starts in clock %0d, before the close", w, dumps[d].first_clock));
        foreach (dumps[d].entries[e]) begin
          hot_entry_t entry;
          entry = dumps[d].entries[e];
          pairs.push_back('{value: longint'(CountLimit) - longint'(entry.count),
                            tag: (longint'(entry.subch) << 27) | longint'(entry.key)});
        end
        stats_exact_topk(pairs, exact, model_inexact);
        foreach (exact[i]) exact[i].value = longint'(CountLimit) - exact[i].value;
        check(dumps[d].inexact == model_inexact,
              $sformatf("window %0d: hot-row report inexact %0d, model %0d", w, dumps[d].inexact, model_inexact));
        if (!dumps[d].inexact) void'(stats_report_equal(dumps[d].report, exact, $sformatf("window %0d hot-row top-k", w)));
        last_dump = dumps[d];
        d++;
      end
      check(d == dumps.size(), $sformatf("%0d dumps in the trace, %0d expected", dumps.size(), d));
    end
    for (int s = 0; s < NumSubch; s++) begin
      expect_reg(StatsBase + 16'(StatsActDrops0 + 4 * s), 32'(refused[s]), '1,
                 $sformatf("ACT_DROPS%0d against the queue model", s));
    end
    for (int s = NumSubch; s < 8; s++) stats_expect(StatsActDrops0 + 4 * s, 32'h0, $sformatf("ACT_DROPS%0d", s));
  endtask

  // the hot-row report registers against the last dump's report records
  task automatic stats_check_hotrow_registers(input hot_dump_t last_dump);
    logic [31:0] value;
    stats_read(StatsStatus, value);
    check(value[3], $sformatf("STATS_STATUS 0x%08h: hot-row report not ready after the last dump", value));
    check(value[4] == last_dump.inexact, $sformatf("STATS_STATUS 0x%08h: hot-row inexact differs from the records",
                                                   value));
    check(!value[5], $sformatf("STATS_STATUS 0x%08h: a dump is still in progress", value));
    stats_expect(StatsHotrowFill, 32'(last_dump.report.size()), "HOTROW_FILL");
    for (int n = 0; n < TopK + 1; n++) begin
      logic [31:0] count;
      logic [31:0] tag;
      stats_read(StatsHotrowTopk + 8 * n, count);
      stats_read(StatsHotrowTopk + 8 * n + 4, tag);
      if (n < last_dump.report.size()) begin
        check(count == 32'(last_dump.report[n].value) && tag == 32'(last_dump.report[n].tag),
              $sformatf("HOTROW_TOPK%0d reads %0d tag 0x%08h, record %0d tag 0x%08h", n, count, tag,
                        last_dump.report[n].value, last_dump.report[n].tag));
      end else begin
        check(count == 0 && tag == 0, $sformatf("HOTROW_TOPK%0d above the fill reads %0d tag 0x%08h", n, count, tag));
      end
    end
  endtask

  // HOTROW_TOPK against the exact top-k of the model's last dumped window, which holds without trace records
  task automatic stats_check_hotrow_model(input int windows, input bit skipped[]);
    topk_pair_t report [$];
    logic [31:0] fill;
    int last;
    int matched;
    int matched_low;
    last = -1;
    matched_low = -1;
    for (int w = 0; w < windows; w++) begin
      if (!skipped[w]) last = w;
    end
    stats_read(StatsHotrowFill, fill);
    for (int n = 0; n < int'(fill) && n < TopK; n++) begin
      logic [31:0] count;
      logic [31:0] tag;
      stats_read(StatsHotrowTopk + 8 * n, count);
      stats_read(StatsHotrowTopk + 8 * n + 4, tag);
      report.push_back('{value: longint'(count), tag: longint'(tag)});
    end
    matched = -1;
    for (int arrival = ArrivalMax; arrival >= ArrivalMin && last >= 0; arrival--) begin
      hot_entry_t expected [][$];
      bit inexact [][NumSubch];
      longint unsigned refused [NumSubch];
      topk_pair_t pairs [$];
      topk_pair_t exact [$];
      bit model_inexact;
      bit same;
      stats_model_windows(arrival, windows, expected, refused, inexact);
      foreach (expected[last][e]) begin
        pairs.push_back('{value: longint'(CountLimit) - longint'(expected[last][e].count),
                          tag: (longint'(expected[last][e].subch) << 27) | longint'(expected[last][e].key)});
      end
      stats_exact_topk(pairs, exact, model_inexact);
      same = exact.size() == report.size();
      foreach (exact[i]) begin
        if (same && (report[i].value != longint'(CountLimit) - exact[i].value || report[i].tag != exact[i].tag)) same = 0;
      end
      if (same) matched = arrival;
      if (!same && exact.size() == report.size() && matched_low < 0) begin
        bit low_same;
        low_same = 1'b1;
        foreach (exact[i]) begin
          if (report[i].value[23:0] != 24'(longint'(CountLimit) - exact[i].value) || report[i].tag != exact[i].tag) begin
            low_same = 1'b0;
          end
        end
        if (low_same) matched_low = arrival;
      end
      if (arrival == ArrivalMin && matched < 0) begin
        if (matched_low >= 0) begin
          $display("statistics: HOTROW_TOPK tags and count bits 23:0 equal the model at tap-to-queue delay %0d, bits 31:24 differ",
                   matched_low);
        end
        check(1'b0, $sformatf("HOTROW_TOPK (%0d entries) matches the model's exact top-k of window %0d for no tap-to-queue delay from %0d to %0d (model %0d entries at delay %0d)",
                              report.size(), last, ArrivalMin, ArrivalMax, exact.size(), arrival));
        foreach (report[i]) begin
          if (i < exact.size() && i < 4) begin
            $display("  entry %0d: register count %0d tag 0x%08h, model count %0d tag 0x%08h", i, report[i].value,
                     report[i].tag, longint'(CountLimit) - exact[i].value, exact[i].tag);
          end
        end
      end
    end
    if (matched >= 0) begin
      $display("statistics: HOTROW_TOPK of window %0d equals the model's exact top-k (%0d entries) at tap-to-queue delay %0d",
               last, report.size(), matched);
    end
  endtask

  task automatic stats_setup_traffic(input int max_acts, input int hot_percent, input int pool);
    stats_max_acts = max_acts;
    stats_hot_percent = hot_percent;
    stats_pool = pool;
    stats_hammer_percent = 0;
    stats_burst_subch = -1;
    traffic = TrafficIdle;
    skid_limit = 0;
  endtask

  // register reset values and the edges of the window
  task automatic stats_check_reset_registers();
    logic [31:0] value;
    bit slverr;
    stats_expect(StatsWindow, 32'd65536, "WINDOW reset value");
    stats_write(StatsWindow, 32'd5);
    stats_expect(StatsWindow, 32'd1024, "WINDOW after a write below 1,024");
    stats_write(StatsWindow, 32'hFFFF_FFFF);
    stats_expect(StatsWindow, 32'h003F_FFFF, "WINDOW keeps 22 bits");
    stats_expect(StatsStatus, 32'h0, "STATS_STATUS reset value");
    stats_expect(StatsWindowCount, 32'h0, "WINDOW_COUNT reset value");
    stats_expect(StatsMarginFill, 32'h0, "MARGIN_FILL reset value");
    stats_expect(StatsHotrowFill, 32'h0, "HOTROW_FILL reset value");
    stats_expect(StatsCmd, 32'h0, "STATS_CMD reads zero");
    for (int s = NumSubch; s < 8; s++) stats_expect(StatsActDrops0 + 4 * s, 32'h0, "ACT_DROPS above NumSubch");
    stats_expect(StatsMarginTopk + 8 * (TopK - 1), 32'h0, "MARGIN_TOPK entry above the fill");
    if (TopK < 64) stats_expect(StatsHotrowTopk + 8 * TopK + 4, 32'h0, "HOTROW_TOPK entry at TopK");
    apb_transfer(1'b0, StatsBase + 16'h0030, '0, value, slverr);
    check(slverr && value == 0, $sformatf("read of 0x3030 in the statistics window: PSLVERR %0d data 0x%08h", slverr,
                                          value));
  endtask

  // windows closing during traffic, the window-closed interrupt and the counters
  task automatic run_stats_windows();
    hot_dump_t dumps [$];
    margin_report_t margins [$];
    hot_dump_t last_dump;
    bit skipped [];
    logic [31:0] value;
    int windows;
    stats_check_reset_registers();
    stats_setup_traffic(2, 40, 90);
    apb_write(RegIrqEnable, 32'h1 << IrqWindow);
    stats_begin(32'h0, 1024);
    check(!irq, "irq_o high before the first window closed");
    fork
      stats_traffic(4 * 1024 + 300);
      begin
        stats_wait_close(0, 4);
        apb_read(RegIrqStatus, value);
        check(value[IrqWindow], $sformatf("IRQ_STATUS 0x%08h: window bit not set after the first close", value));
        check(irq, "irq_o low with the window interrupt enabled and pending");
        apb_write(RegIrqStatus, 32'h1 << IrqWindow);
        repeat (2) @(posedge clk);
        check(!irq, "irq_o stays high after the window bit was cleared");
        apb_read(RegIrqStatus, value);
        check(!value[IrqWindow], $sformatf("IRQ_STATUS 0x%08h: window bit set again before the second close", value));
        stats_wait_close(1, 4);
        apb_read(RegIrqStatus, value);
        check(value[IrqWindow], $sformatf("IRQ_STATUS 0x%08h: window bit not set after the second close", value));
        stats_read(StatsWindowCount, value);
        check(value == 32'(stats_closes(cycle)), $sformatf("WINDOW_COUNT %0d, %0d windows closed", value,
                                                           stats_closes(cycle)));
      end
    join
    stats_wait_close(3, 600);
    windows = int'(stats_closes(cycle));
    stats_expect(StatsWindowCount, 32'(windows), "WINDOW_COUNT");
    stats_expect(StatsDumpSkips, 32'h0, "DUMP_SKIPS with every dump finished in time");
    stats_expect(StatsHotrowBusy, 32'h0, "HOTROW_BUSY");
    // stop the windows, so that the report registers keep the last traced dump
    ctrl_value &= ~(32'h1 << CtrlStats);
    apb_write(RegCtrl, ctrl_value);
    stats_log_on = 1'b0;
    end_capture();
    apb_write(RegIrqEnable, 32'h0);
    stats_collect(dumps, margins);
    skipped = new[windows];
    foreach (skipped[w]) skipped[w] = 1'b0;
    stats_check_dumps(dumps, windows, skipped, last_dump);
    stats_check_hotrow_model(windows, skipped);
    check(dumps.size() >= 3, $sformatf("only %0d dumps in the trace", dumps.size()));
    check(margins.size() == 0, "margin top-k records without a freeze");
    if (dumps.size() > 0) stats_check_hotrow_registers(last_dump);
  endtask

  // one row hammered on each subchannel among background rows that overflow the table
  task automatic run_stats_hammer();
    hot_dump_t dumps [$];
    margin_report_t margins [$];
    hot_dump_t last_dump;
    bit skipped [];
    int windows;
    stats_setup_traffic(2, 10, 200);
    stats_hammer_percent = 30;
    for (int s = 0; s < NumSubch; s++) begin
      stats_hammer_key[s] = stats_key(int'(Cfg.NumRanks) - 1, s % int'(Cfg.NumBankGroups), 1, 'h2A000 + s);
    end
    stats_begin(32'h0, 1024);
    stats_traffic(2 * 1024 + 200);
    stats_wait_close(1, 600);
    windows = int'(stats_closes(cycle));
    // stop the windows, so that the report registers keep the last traced dump
    ctrl_value &= ~(32'h1 << CtrlStats);
    apb_write(RegCtrl, ctrl_value);
    stats_log_on = 1'b0;
    end_capture();
    stats_collect(dumps, margins);
    skipped = new[windows];
    foreach (skipped[w]) skipped[w] = 1'b0;
    stats_check_dumps(dumps, windows, skipped, last_dump);
    stats_check_hotrow_model(windows, skipped);
    foreach (dumps[d]) begin
      bit found [NumSubch];
      for (int s = 0; s < NumSubch; s++) found[s] = 1'b0;
      // the hammered rows are the hottest, so they lead the report
      for (int i = 0; i < dumps[d].report.size() && i < NumSubch; i++) begin
        for (int s = 0; s < NumSubch; s++) begin
          if (dumps[d].report[i].tag == ((longint'(s) << 27) | longint'(stats_hammer_key[s]))) found[s] = 1'b1;
        end
      end
      for (int s = 0; s < NumSubch; s++) begin
        check(found[s], $sformatf("dump %0d: the row hammered on subchannel %0d is not among the first %0d of the report",
                                  d, s, NumSubch));
      end
    end
    if (dumps.size() > 0) stats_check_hotrow_registers(last_dump);
  endtask

  // four ACTs a clock on subchannel 0 for 24 clocks of window 1 fill the ACT queue, which takes two a clock
  task automatic run_stats_overflow();
    hot_dump_t dumps [$];
    margin_report_t margins [$];
    hot_dump_t last_dump;
    bit skipped [];
    int windows;
    longint unsigned refused;
    stats_setup_traffic(1, 30, 40);
    stats_begin(32'h0, 1024);
    stats_traffic(300);
    stats_wait_close(0, 0);
    stats_traffic(300);
    stats_burst_subch = 0;
    stats_traffic(24);
    stats_burst_subch = -1;
    stats_traffic(300);
    stats_wait_close(1, 600);
    windows = int'(stats_closes(cycle));
    stats_log_on = 1'b0;
    end_capture();
    stats_collect(dumps, margins);
    skipped = new[windows];
    foreach (skipped[w]) skipped[w] = 1'b0;
    stats_check_dumps(dumps, windows, skipped, last_dump);
    stats_check_hotrow_model(windows, skipped);
    begin
      hot_entry_t expected [][$];
      bit inexact [][NumSubch];
      longint unsigned refused_all [NumSubch];
      stats_model_windows(ArrivalMin, windows, expected, refused_all, inexact);
      refused = refused_all[0];
    end
    check(refused >= 30, $sformatf("the burst refused only %0d ACTs in the model", refused));
    // only subchannel 0 refused ACTs, in window 1
    foreach (dumps[d]) begin
      foreach (dumps[d].entries[e]) begin
        check(dumps[d].entries[e].inexact == (d == 1 && dumps[d].entries[e].subch == 0),
              $sformatf("dump %0d: subchannel %0d record inexact %0d", d, dumps[d].entries[e].subch,
                        dumps[d].entries[e].inexact));
      end
    end
  endtask

  // margin reports on legal traffic with injected violations, with every rule and then with one rule sampled
  task automatic stats_margin_phase(input int rules[$], input int clocks);
    start_legal_traffic_keep();
    for (int i = 0; i < rules.size(); i++) begin
      repeat (clocks / (rules.size() + 1)) @(posedge clk);
      sched.inject(rules[i], sched.below(NumSubch));
      while (sched.directed_busy()) @(posedge clk);
      check(sched.directed_ok, $sformatf("rule %0d not injected: %s", rules[i], sched.directed_message));
    end
    repeat (clocks / (rules.size() + 1)) @(posedge clk);
    traffic = TrafficIdle;
    repeat (QuietClocks) @(posedge clk);
  endtask

  function automatic void start_legal_traffic_keep();
    if (sched == null) start_legal_traffic();
    traffic = TrafficLegal;
  endfunction

  task automatic stats_freeze_and_check(input string what, output topk_pair_t exact[$]);
    logic [31:0] value;
    int polls;
    bit model_inexact;
    stats_write(StatsCmd, 32'h1);
    polls = 0;
    do begin
      stats_read(StatsStatus, value);
      polls++;
    end while (!value[1] && polls < 100);
    check(value[1] && value[0], $sformatf("%s: STATS_STATUS 0x%08h, margin report not ready after the freeze", what,
                                          value));
    check(!value[2], $sformatf("%s: STATS_STATUS 0x%08h, margin report inexact", what, value));
    stats_exact_topk(stats_samples, exact, model_inexact);
    $display("%s: %0d margin samples, %0d distinct kept by the model", what, stats_samples.size(), exact.size());
    stats_expect(StatsMarginFill, 32'(exact.size()), {what, ": MARGIN_FILL"});
    stats_expect(StatsMarginBusy, 32'h0, {what, ": MARGIN_BUSY"});
    begin
      topk_pair_t report [$];
      for (int n = 0; n < TopK; n++) begin
        logic [31:0] margin;
        logic [31:0] tag;
        stats_read(StatsMarginTopk + 8 * n, margin);
        stats_read(StatsMarginTopk + 8 * n + 4, tag);
        if (n < exact.size()) begin
          report.push_back('{value: longint'($signed(margin)), tag: longint'(tag)});
        end else begin
          check(margin == 0 && tag == 0, $sformatf("%s: MARGIN_TOPK%0d above the fill reads %0d tag 0x%08h", what, n,
                                                   margin, tag));
        end
      end
      if (!value[2]) void'(stats_report_equal(report, exact, {what, ": MARGIN_TOPK"}));
    end
  endtask

  task automatic run_stats_margin();
    topk_pair_t first_exact [$];
    topk_pair_t second_exact [$];
    hot_dump_t dumps [$];
    margin_report_t margins [$];
    logic [31:0] value;
    longint unsigned missed;
    int one_rule;
    int rules [$];
    int no_rules [$];
    pd_timing_t timing;
    skid_limit = 0;
    stats_tm = pd_checker_model_pkg::pdtm_new(NumSubch, int'(Cfg.NumRanks), int'(Cfg.NumBankGroups),
                                              int'(Cfg.NumBanksPerGroup), TsWidth);
    program_timing(team_timing());
    timing = team_timing();
    for (int n = 0; n < NumTimingRegs; n++) pd_checker_model_pkg::pdtm_set_timing(stats_tm, n, int'(timing[n]));
    pd_checker_model_pkg::pdtm_set_enable(stats_tm, 0);
    stats_log_on = 1'b0;
    stats_begin(32'h1 << CtrlChecker, 1 << 21);
    stats_log_on = 1'b0;
    pd_checker_model_pkg::pdtm_set_enable(stats_tm, 1);
    stats_samples.delete();
    stats_margin_on = 1'b1;
    sched = null;
    rules = '{R_RCD, R_RP, R_RRD_S, R_CCD_L, R_FAW};
    stats_margin_phase(rules, 2400);
    stats_margin_on = 1'b0;
    stats_freeze_and_check("every rule sampled", first_exact);

    // samples taken while frozen are missed
    stats_samples.delete();
    stats_margin_on = 1'b1;
    stats_margin_phase(no_rules, 300);
    stats_margin_on = 1'b0;
    missed = stats_samples.size();
    stats_expect(StatsMarginMissed, 32'(missed), "MARGIN_MISSED after traffic while frozen");
    stats_read(StatsStatus, value);
    check(value[2] && value[1], $sformatf("STATS_STATUS 0x%08h: missed pairs did not set the inexact flag", value));
    check(missed > 10, $sformatf("only %0d samples while frozen", missed));

    // clear, then sample one rule
    stats_write(StatsCmd, 32'h2);
    repeat (3) @(posedge clk);
    stats_read(StatsStatus, value);
    check(value[2:0] == 3'b000, $sformatf("STATS_STATUS 0x%08h after the clear", value));
    stats_expect(StatsMarginFill, 32'h0, "MARGIN_FILL after the clear");
    one_rule = R_RCD;
    apb_write(RegMarginMaskLo, 32'h1 << one_rule);
    apb_write(RegMarginMaskHi, 32'h0);
    pd_checker_model_pkg::pdtm_set_margin_mask(stats_tm, longint'(64'h1 << one_rule));
    stats_samples.delete();
    stats_margin_on = 1'b1;
    rules = '{R_RCD, R_RP, R_RCD};
    stats_margin_phase(rules, 1500);
    stats_margin_on = 1'b0;
    stats_freeze_and_check("one rule sampled", second_exact);
    foreach (second_exact[i]) begin
      check(second_exact[i].tag[17:12] == 6'(one_rule), $sformatf("model sample of rule %0d with the mask at one rule",
                                                                 second_exact[i].tag[17:12]));
    end
    check(second_exact.size() > 0 && second_exact[0].value < 0, "the injected tRCD violation is not the first entry");
    apb_write(RegMarginMaskLo, 32'hFFFF_FFFF);
    apb_write(RegMarginMaskHi, 32'h0000_07FF);
    end_capture();
    stats_collect(dumps, margins);
    check(sched.errors == 0, $sformatf("host scheduler broke %0d rules: %s", sched.errors, sched.error_text));
    check(dumps.size() == 0, "hot-row dumps with a window of 2^21 clocks");
    check(margins.size() == 2, $sformatf("%0d margin reports in the trace, expected 2", margins.size()));
    if (margins.size() > 0) begin
      check(!margins[0].inexact, "first margin report in the trace is flagged inexact");
      void'(stats_report_equal(margins[0].report, first_exact, "first margin report in the trace"));
    end
    if (margins.size() > 1) begin
      check(!margins[1].inexact, "second margin report in the trace is flagged inexact");
      void'(stats_report_equal(margins[1].report, second_exact, "second margin report in the trace"));
    end
    stats_tm = -1;
  endtask

  // a build without statistics reads the window as zero, takes no write and writes no statistics record
  task automatic run_stats_absent();
    logic [31:0] value;
    bit slverr;
    stats_setup_traffic(2, 40, 90);
    stats_write(StatsWindow, 32'd2048);
    stats_write(StatsCmd, 32'h1);
    apb_write(RegIrqEnable, 32'h1 << IrqWindow);
    for (int address = 0; address < 'h1000; address += (address < 'h100) ? 4 : 'h44) begin
      apb_transfer(1'b0, StatsBase + 16'(address), '0, value, slverr);
      check(!slverr && value == 0, $sformatf("statistics window 0x%04h: PSLVERR %0d data 0x%08h", StatsBase + address,
                                             slverr, value));
    end
    stats_acts.delete();
    stats_log_on = 1'b1;
    stats_window = 1024;
    begin_capture(32'h1 << CtrlStats);
    stats_write(StatsWindow, 32'd1024);
    stats_traffic(2400);
    stats_log_on = 1'b0;
    check(!irq, "irq_o high in a build without statistics");
    apb_read(RegIrqStatus, value);
    check(!value[IrqWindow], $sformatf("IRQ_STATUS 0x%08h: window bit set without statistics", value));
    stats_expect(StatsWindowCount, 32'h0, "WINDOW_COUNT without statistics");
    stats_expect(StatsActDrops0, 32'h0, "ACT_DROPS0 without statistics");
    end_capture();
    check(pd_dpi_dec_count(mon_dec, CountHotrows) == 0 && pd_dpi_dec_count(mon_dec, CountTopks) == 0,
          $sformatf("%0d hot-row and %0d top-k records without statistics", pd_dpi_dec_count(mon_dec, CountHotrows),
                    pd_dpi_dec_count(mon_dec, CountTopks)));
    check(stats_acts.size() > 1000, $sformatf("only %0d ACTs issued", stats_acts.size()));
    apb_write(RegIrqEnable, 32'h0);
  endtask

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

  // refresh runs inside one clock, and near misses that must stay single records
  task automatic run_codec_runs();
    longint unsigned runs_expected;
    runs_expected = 0;
    check(codec_on, "the refresh-run test needs +codec and a build with the codec");
    begin_capture(32'h0);
    for (int round = 0; round < 400; round++) begin
      bundle_t bundle;
      bundle = '0;
      for (int s = 0; s < NumSubch; s++) begin
        int kind;
        int spacing;
        int count;
        int rank;
        int bg;
        bit ap;
        kind = $urandom_range(4);
        bg = $urandom_range(Cfg.NumBankGroups - 1);
        rank = $urandom_range(Cfg.NumRanks - 1);
        ap = ($urandom_range(3) == 0);
        case (kind)
          0, 1: begin
            // REFsb or RFMsb over consecutive banks at a constant spacing
            count = $urandom_range(Cfg.NumBanksPerGroup, 2);
            spacing = $urandom_range(7 / (count - 1), 1);
            for (int k = 0; k < count; k++) begin
              pd_slot_t slot;
              slot = '0;
              slot.valid = 1'b1;
              slot.cmd = pd_cmd_e'(kind == 0 ? CmdRefSb : CmdRfmSb);
              slot.ap = ap;
              slot.rank = pd_rank_t'(rank);
              slot.bg = pd_bg_t'(bg);
              slot.bank = pd_bank_t'(k);
              bundle[s][k*spacing] = slot;
            end
            runs_expected++;
          end
          2: begin
            // REFab or RFMab over consecutive ranks
            if (Cfg.NumRanks < 2) continue;
            count = $urandom_range((Cfg.NumRanks > 8) ? 8 : Cfg.NumRanks, 2);
            spacing = $urandom_range(7 / (count - 1), 1);
            for (int k = 0; k < count; k++) begin
              pd_slot_t slot;
              slot = '0;
              slot.valid = 1'b1;
              slot.cmd = pd_cmd_e'($urandom_range(1) ? CmdRefAb : CmdRfmAb);
              slot.cmd = (k == 0) ? slot.cmd : bundle[s][0].cmd;
              slot.ap = ap;
              slot.rank = pd_rank_t'(k);
              slot.bg = pd_bg_t'(bg);
              bundle[s][k*spacing] = slot;
            end
            runs_expected++;
          end
          3: begin
            // uneven spacing: the first two, or the last two, form a run and the third stays alone
            for (int k = 0; k < 3; k++) begin
              pd_slot_t slot;
              slot = '0;
              slot.valid = 1'b1;
              slot.cmd = pd_cmd_e'(CmdRefSb);
              slot.rank = pd_rank_t'(rank);
              slot.bg = pd_bg_t'(bg);
              slot.bank = pd_bank_t'(k % Cfg.NumBanksPerGroup);
              bundle[s][(k == 2) ? 6 : k] = slot;
            end
            runs_expected++;
          end
          default: begin
            // a changed bank group breaks the run
            for (int k = 0; k < 2; k++) begin
              pd_slot_t slot;
              slot = '0;
              slot.valid = 1'b1;
              slot.cmd = pd_cmd_e'(CmdRefSb);
              slot.rank = pd_rank_t'(rank);
              slot.bg = pd_bg_t'((bg + k) % Cfg.NumBankGroups);
              slot.bank = pd_bank_t'(k % Cfg.NumBanksPerGroup);
              bundle[s][2*k] = slot;
            end
            if (Cfg.NumBankGroups < 2) runs_expected++;
          end
        endcase
      end
      bundle_queue.push_back(bundle);
      repeat (3) @(posedge clk);
    end
    while (bundle_queue.size() > 0) @(posedge clk);
    end_capture();
    check_capture_registers();
    $display("runs: %0d refresh-run records, %0d expected", pd_dpi_dec_count(mon_dec, CountRuns), runs_expected);
    check(pd_dpi_dec_count(mon_dec, CountRuns) == runs_expected,
          $sformatf("%0d refresh-run records, the shortest forms have %0d", pd_dpi_dec_count(mon_dec, CountRuns),
                    runs_expected));
  endtask

  // ratio of raw bytes to every byte written to the buffer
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

  task automatic run_compression();
    string pattern;
    real target;
    real ratio;
    longint unsigned lines;
    longint unsigned commands;
    if (!$value$plusargs("pattern=%s", pattern)) pattern = "seq";
    target = (pattern == "seq") ? 3.0 : 1.8;
    check(codec_on, "the compression test needs +codec and a build with the codec");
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
    pd_dpi_dec_keep(mon_dec, 1);
    traffic = TrafficFull;
    full_count = 4;
    skid_limit = SkidSafeLimit;
    begin_capture(32'h0000_0010);
    while (monitor_lines < longint'(BufferLines) * 3 / 2 + 37) @(posedge clk);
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
    while (pd_dpi_dec_pop(mon_dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      if (kind == 'h100) full.push_back('{key: {field_a[60:0], 3'(subch)}, ts: ts, row: field_b});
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
    ctrl_value &= ~32'h1;
    apb_write(RegCtrl, ctrl_value);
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
    ctrl_value &= ~32'h1;
    apb_write(RegCtrl, ctrl_value);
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
    ctrl_value &= ~32'h1;
    apb_write(RegCtrl, ctrl_value);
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
      end
    end
    check(found == 1, "no trigger record in the monitored trace");
    apb_read(RegStatus, value);
    check(value[StatusTriggered] && value[StatusFrozen] && value[StatusDone],
          $sformatf("STATUS 0x%08h after the freeze", value));
    expect_reg(RegTrigCount, 32'(trig_index), '1, "TRIG_COUNT");
    axi_check_pointers();
    total = axi_mem.acked_bytes / 64;
    check(total == monitor_lines || (open_pending && total == monitor_lines + 1),
          $sformatf("%0d lines acknowledged at the freeze, the packer closed %0d", total, monitor_lines));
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
      "top_viol_latency": run_viol_latency();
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
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    report_traffic();
    if (stray_lines != 0) $display("note: %0d lines left the packer while the monitor was off", stray_lines);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
