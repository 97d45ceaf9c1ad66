module tb_regs;

  timeunit 1ns; timeprecision 1ps;

  import pd_pkg::*;

`ifdef TB_REGS_MIN
  localparam pd_cfg_t Cfg = PdMinCfg;
`elsif TB_REGS_MAX
  localparam pd_cfg_t Cfg = PdMaxCfg;
`else
  localparam pd_cfg_t Cfg = PdDefaultCfg;
`endif

  localparam int unsigned NumLines = Cfg.BufferKiB * 16;
  localparam pd_ts_t TsMask = (Cfg.TsWidth >= TsMaxWidth) ? '1 : ((pd_ts_t'(1) << Cfg.TsWidth) - 1);
  localparam int unsigned NumIrqs = 7;
  localparam int unsigned MaxAckDelay = 24;
  localparam longint unsigned CounterMax = 64'hffff_ffff;
  localparam longint unsigned CycleLimit = 2_000_000;
  localparam logic [31:0] IdValue = 32'h5044_0001;
  localparam logic [31:0] NoMargin = 32'h7fff_ffff;
  localparam int unsigned RecordLanes = 5;

  import "DPI-C" function int unsigned tb_regs_header_offset(
    input string name,
    input int index
  );
  import "DPI-C" function int unsigned tb_regs_header_fields(input string name);
  import "DPI-C" function int unsigned tb_regs_header_constant(input string name);

  // register kinds of the register map
  typedef enum int {
    KHole,
    KId,
    KFeature0,
    KFeature1,
    KCtrl,
    KStatus,
    KIrqStatus,
    KIrqEnable,
    KSwTrigger,
    KPretrigDepth,
    KWriteLine,
    KOldestLine,
    KTrigLine,
    KTrigCount,
    KReadLine,
    KRecords,
    KBlockSeq,
    KOffsetLo,
    KOffsetHi,
    KLineData,
    KSkidDrops,
    KTraceDrops,
    KSideDrops,
    KTiming,
    KRuleEnableLo,
    KRuleEnableHi,
    KMarginMaskLo,
    KMarginMaskHi,
    KSkippedChecks,
    KViolCount,
    KMinMargin,
    KUnit
  } kind_e;

  typedef struct {
    kind_e kind;
    int    index;
    int    word;
  } target_t;

  // clock, reset and the DUT
  logic                                clk;
  logic                                rst_n;
  pd_apb_req_t                         req;
  pd_apb_rsp_t                         rsp;
  pd_ctrl_t                            ctrl;
  pd_timing_t                          timing;
  logic        [            63:0]      rule_enable;
  logic        [            63:0]      margin_mask;
  logic        [            23:0]      pretrig_depth;
  logic                                sw_trigger;
  logic                                rd_req;
  logic        [            19:0]      rd_line;
  logic                                rd_ack;
  logic        [           511:0]      rd_data;
  logic                                capturing;
  logic                                triggered;
  logic                                done;
  logic                                wrapped;
  logic                                frozen;
  logic        [            19:0]      write_line;
  logic        [            19:0]      oldest_line;
  logic        [            19:0]      trig_line;
  logic        [            31:0]      trig_count;
  logic        [            31:0]      records;
  logic        [            31:0]      block_seq;
  logic                                trigger_event;
  logic                                done_event;
  pd_ts_t                              offset;
  pd_itime_t                           stamp_itime;
  pd_ts_t                              stamp_ts;
  logic        [Cfg.NumSubch-1:0][3:0] skid_drop_inc;
  logic        [Cfg.NumSubch-1:0][7:0] trace_drop_inc;
  logic        [             7:0]      side_drop_inc;
  logic                                gap_event;
  logic        [    NumRules-1:0][7:0] viol_inc;
  logic        [            15:0]      skipped_inc;
  pd_margin_t  [    NumRules-1:0]      min_margin;
  logic        [    NumRules-1:0]      min_clear;
  logic                                irq;
  pd_ureg_req_t [NumUnitWindows-1:0]   unit_req;
  pd_ureg_rsp_t [NumUnitWindows-1:0]   unit_rsp;
  logic                                window_event;
  logic                                drain_error;
  logic                                ring_threshold;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pd_regs #(
    .Cfg      (Cfg),
    .apb_req_t(pd_apb_req_t),
    .apb_rsp_t(pd_apb_rsp_t)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .apb_req_i       (req),
    .apb_rsp_o       (rsp),
    .ctrl_o          (ctrl),
    .timing_o        (timing),
    .rule_enable_o   (rule_enable),
    .margin_mask_o   (margin_mask),
    .pretrig_depth_o (pretrig_depth),
    .sw_trigger_o    (sw_trigger),
    .rd_req_o        (rd_req),
    .rd_line_o       (rd_line),
    .rd_ack_i        (rd_ack),
    .rd_data_i       (rd_data),
    .capturing_i     (capturing),
    .triggered_i     (triggered),
    .done_i          (done),
    .wrapped_i       (wrapped),
    .frozen_i        (frozen),
    .write_line_i    (write_line),
    .oldest_line_i   (oldest_line),
    .trig_line_i     (trig_line),
    .trig_count_i    (trig_count),
    .records_i       (records),
    .block_seq_i     (block_seq),
    .trigger_event_i (trigger_event),
    .done_event_i    (done_event),
    .stamp_itime_i   (stamp_itime),
    .stamp_ts_i      (stamp_ts),
    .skid_drop_inc_i (skid_drop_inc),
    .trace_drop_inc_i(trace_drop_inc),
    .side_drop_inc_i (side_drop_inc),
    .gap_event_i     (gap_event),
    .viol_inc_i      (viol_inc),
    .skipped_inc_i   (skipped_inc),
    .min_margin_i    (min_margin),
    .min_clear_o     (min_clear),
    .unit_req_o      (unit_req),
    .unit_rsp_i      (unit_rsp),
    .window_event_i  (window_event),
    .drain_error_i   (drain_error),
    .ring_threshold_i(ring_threshold),
    .irq_o           (irq)
  );

  // Each unit window holds UnitStandIns registers of this stand-in unit,
  // which answers from its address a clock later, from a register, and takes
  // the write strobe for the words it holds. A unit left out of the build
  // answers every word with zero, as the top ties it.
  localparam int unsigned UnitStandIns = 8;
  localparam logic [NumUnitWindows-1:0] UnitsBuilt = NumUnitWindows'(
      {Cfg.HasAxiDrain, Cfg.HasStats, 2'b11});
  logic [NumUnitWindows-1:0][UnitStandIns-1:0][31:0] unit_regs;

  function automatic bit stand_in_hit(int unsigned unit, logic [UnitAddrWidth-1:0] addr);
    return addr < UnitAddrWidth'(UnitStandIns) || !UnitsBuilt[unit];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_regs <= '0;
      for (int unit = 0; unit < NumUnitWindows; unit++) begin
        unit_rsp[unit].hit   <= !UnitsBuilt[unit];
        unit_rsp[unit].rdata <= '0;
      end
    end else begin
      for (int unit = 0; unit < NumUnitWindows; unit++) begin
        if (UnitsBuilt[unit]) begin
          unit_rsp[unit].hit   <= stand_in_hit(unit, unit_req[unit].addr);
          unit_rsp[unit].rdata <= stand_in_hit(unit, unit_req[unit].addr) ?
              unit_regs[unit][unit_req[unit].addr[2:0]] : 32'hdead_beef;
        end
        if (unit_req[unit].write && stand_in_hit(unit, unit_req[unit].addr)) begin
          unit_regs[unit][unit_req[unit].addr[2:0]] <= unit_req[unit].wdata;
        end
      end
    end
  end

  tb_apb_checker #(
    .MaxWait(MaxAckDelay + 4)
  ) u_apb_checker (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (req),
    .rsp_i (rsp)
  );

  // register map

  typedef enum int {
    AccHole,
    AccRO,
    AccRW,
    AccRC,
    AccW1C,
    AccWO,
    AccUnit
  } access_e;

  localparam int unsigned MapTimingRegs = 38;
  localparam int unsigned MapRules = 43;
  localparam int unsigned WindowBase = 'h1000;
  localparam int unsigned WindowBytes = 'h1000;

  function automatic bit unit_built(int unsigned unit);
    return UnitsBuilt[unit];
  endfunction

  function automatic bit in_window(logic [15:0] addr);
    return addr >= WindowBase && addr < WindowBase + NumUnitWindows * WindowBytes;
  endfunction

  function automatic target_t decode(logic [15:0] addr);
    target_t target = '{kind: KHole, index: 0, word: 0};
    int unsigned offset;
    if (addr[1:0] != 2'b00) return target;
    case (addr)
      16'h0000: target.kind = KId;
      16'h0004: target.kind = KFeature0;
      16'h0008: target.kind = KFeature1;
      16'h0010: target.kind = KCtrl;
      16'h0014: target.kind = KStatus;
      16'h0018: target.kind = KIrqStatus;
      16'h001C: target.kind = KIrqEnable;
      16'h0020: target.kind = KSwTrigger;
      16'h0024: target.kind = KPretrigDepth;
      16'h0030: target.kind = KWriteLine;
      16'h0034: target.kind = KOldestLine;
      16'h0038: target.kind = KTrigLine;
      16'h003C: target.kind = KTrigCount;
      16'h0040: target.kind = KReadLine;
      16'h0044: target.kind = KRecords;
      16'h0048: target.kind = KBlockSeq;
      16'h0050: target.kind = KOffsetLo;
      16'h0054: target.kind = KOffsetHi;
      16'h0140: target.kind = KSideDrops;
      16'h0300: target.kind = KRuleEnableLo;
      16'h0304: target.kind = KRuleEnableHi;
      16'h0308: target.kind = KMarginMaskLo;
      16'h030C: target.kind = KMarginMaskHi;
      16'h0310: target.kind = KSkippedChecks;
      default:  ;
    endcase
    if (target.kind != KHole) return target;

    // register arrays
    if (addr >= 16'h0080 && addr < 16'h0080 + 4 * 16) begin
      target.kind  = KLineData;
      target.index = (addr - 16'h0080) / 4;
    end else if (addr >= 16'h0100 && addr < 16'h0100 + 4 * MaxSubch) begin
      target.kind  = KSkidDrops;
      target.index = (addr - 16'h0100) / 4;
    end else if (addr >= 16'h0120 && addr < 16'h0120 + 4 * MaxSubch) begin
      target.kind  = KTraceDrops;
      target.index = (addr - 16'h0120) / 4;
    end else if (addr >= 16'h0200 && addr < 16'h0200 + 4 * MapTimingRegs) begin
      target.kind  = KTiming;
      target.index = (addr - 16'h0200) / 4;
    end else if (addr >= 16'h0400 && addr < 16'h0400 + 4 * MapRules) begin
      target.kind  = KViolCount;
      target.index = (addr - 16'h0400) / 4;
    end else if (addr >= 16'h0600 && addr < 16'h0600 + 16 * MapRules) begin
      target.kind  = KMinMargin;
      target.index = (addr - 16'h0600) / 16;
      target.word  = (addr / 4) % 4;
    end

    // A window of a unit left out reads zero throughout, and the stand-in
    // unit of a built one decodes its first UnitStandIns words.
    if (in_window(addr)) begin
      offset = addr - WindowBase;
      if (!unit_built(offset / WindowBytes) || (offset % WindowBytes) / 4 < UnitStandIns) begin
        target.kind  = KUnit;
        target.index = offset / WindowBytes;
        target.word  = (offset % WindowBytes) / 4;
      end
    end
    return target;
  endfunction

  function automatic kind_e kind_of(logic [15:0] addr);
    target_t target = decode(addr);
    return target.kind;
  endfunction

  function automatic access_e access_of(kind_e kind);
    case (kind)
      KHole: return AccHole;
      KCtrl, KIrqEnable, KPretrigDepth, KReadLine, KTiming, KRuleEnableLo, KRuleEnableHi,
          KMarginMaskLo, KMarginMaskHi:
      return AccRW;
      KIrqStatus: return AccW1C;
      KSwTrigger: return AccWO;
      KSkidDrops, KTraceDrops, KSideDrops, KSkippedChecks, KViolCount: return AccRC;
      KUnit: return AccUnit;
      default: return AccRO;
    endcase
  endfunction

  // the timing checker's registers read zero in a build without it
  function automatic bit checker_register(kind_e kind);
    return kind inside {KTiming, KRuleEnableLo, KRuleEnableHi, KMarginMaskLo, KMarginMaskHi,
                        KSkippedChecks, KViolCount, KMinMargin};
  endfunction

  // Writable bits of a RW register. CTRL bits of units left out of the build
  // are taken as reserved.
  function automatic logic [31:0] write_mask(kind_e kind);
    if (checker_register(kind) && !Cfg.HasChecker) return '0;
    case (kind)
      KCtrl:
      return 32'h11 | 32'(Cfg.HasCodec) << 1 | 32'(Cfg.HasChecker) << 2 |
          32'(Cfg.HasStats) << 3 | 32'(Cfg.HasAxiDrain) << 5;
      KIrqEnable: return 32'h7F;
      KPretrigDepth: return 32'hFF_FFFF;
      KReadLine: return NumLines - 1;
      KTiming: return 32'hFFFF;
      KRuleEnableLo, KMarginMaskLo: return 32'hFFFF_FFFF;
      KRuleEnableHi, KMarginMaskHi: return 32'h7FF;
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] reset_value(kind_e kind);
    return kind inside {KRuleEnableLo, KRuleEnableHi, KMarginMaskLo, KMarginMaskHi} ?
        write_mask(kind) : '0;
  endfunction

  logic [15:0] register_addrs[$];
  logic [15:0] hole_addrs[$];

  function automatic void build_address_lists();
    register_addrs.delete();
    hole_addrs.delete();
    for (int addr = 0; addr < WindowBase; addr += 4) begin
      if (kind_of(16'(addr)) == KHole) hole_addrs.push_back(16'(addr));
      else register_addrs.push_back(16'(addr));
    end
    // the stand-in registers of every unit window and the word after them
    for (int unit = 0; unit < NumUnitWindows; unit++) begin
      for (int word = 0; word <= UnitStandIns; word++) begin
        logic [15:0] addr = 16'(WindowBase + unit * WindowBytes + 4 * word);
        if (kind_of(addr) == KHole) hole_addrs.push_back(addr);
        else register_addrs.push_back(addr);
      end
    end
  endfunction

  // register model

  logic [31:0] stored[int];
  longint unsigned counts[int];
  longint unsigned added[int];
  bit cleared[int];
  logic [NumIrqs-1:0] irq_status;
  logic [31:0] unit_value[NumUnitWindows][UnitStandIns];
  logic [511:0] held_line;

  function automatic logic [31:0] feature0_value();
    return 32'(Cfg.NumSubch - 1) | 32'(Cfg.NumRanks - 1) << 4 | 32'(Cfg.NumBankGroups - 1) << 8 |
        32'(Cfg.NumBanksPerGroup == 4) << 11 | 32'(Cfg.TsWidth) << 12 |
        32'(Cfg.TrigStates - 1) << 19 | 32'(Cfg.TrigComparators - 1) << 23 |
        32'(Cfg.HasCodec) << 28 | 32'(Cfg.HasChecker) << 29 | 32'(Cfg.HasStats) << 30 |
        32'(Cfg.HasAxiDrain) << 31;
  endfunction

  function automatic logic [31:0] feature1_value();
    int unsigned width = Cfg.AxiDataWidth == 128 ? 0 : Cfg.AxiDataWidth == 256 ? 1 : 2;
    return 32'(Cfg.TopK) | 32'(Cfg.VictimDepth) << 7 | 32'(Cfg.BufferKiB) << 11 |
        32'(width) << 22 | 32'(RecordLanes) << 24;
  endfunction

  // counters by address
  int counter_list[$];

  function automatic void list_counters();
    int addrs[$];
    for (int s = 0; s < Cfg.NumSubch; s++) begin
      addrs.push_back('h100 + 4 * s);
      addrs.push_back('h120 + 4 * s);
    end
    addrs.push_back('h140);
    if (Cfg.HasChecker) begin
      addrs.push_back('h310);
      for (int rule = 0; rule < MapRules; rule++) addrs.push_back('h400 + 4 * rule);
    end
    counter_list = addrs;
  endfunction

  function automatic longint unsigned increment_of(int addr);
    if (addr >= 'h100 && addr < 'h120) return skid_drop_inc[(addr-'h100)/4];
    if (addr >= 'h120 && addr < 'h140) return trace_drop_inc[(addr-'h120)/4];
    if (addr == 'h140) return side_drop_inc;
    if (addr == 'h310) return skipped_inc;
    return viol_inc[(addr-'h400)/4];
  endfunction

  function automatic void model_reset();
    stored.delete();
    counts.delete();
    added.delete();
    cleared.delete();
    for (int addr = 0; addr < WindowBase; addr += 4) begin
      target_t target = decode(16'(addr));
      if (access_of(target.kind) == AccRW) stored[addr] = reset_value(target.kind);
    end
    list_counters();
    foreach (counter_list[n]) begin
      counts[counter_list[n]]  = 0;
      added[counter_list[n]]   = 0;
      cleared[counter_list[n]] = 1'b0;
    end
    irq_status = '0;
    foreach (unit_value[unit, word]) unit_value[unit][word] = '0;
    held_line = '0;
  endfunction

  function automatic logic [31:0] margin_word(int rule, int word, output bit unspecified);
    pd_margin_t entry = min_margin[rule];
    unspecified = 1'b0;
    if (!Cfg.HasChecker) return '0;
    if (!entry.valid) begin
      // only the margin word is given before a pair is checked
      unspecified = word != 0;
      return word == 0 ? NoMargin : '0;
    end
    case (word)
      0: return 32'(signed'(entry.margin));
      1: return 32'(entry.subch) | 32'(entry.rank) << 3 | 32'(entry.bg) << 7 | 32'(entry.bank) << 10;
      2: return entry.ts[31:0];
      default: return entry.ts[63:32];
    endcase
  endfunction

  // value of a register in this clock
  function automatic logic [31:0] register_value(logic [15:0] addr, output bit unspecified);
    target_t target = decode(addr);
    unspecified = 1'b0;
    case (access_of(target.kind))
      AccHole, AccWO: return '0;
      AccRW: return stored[addr];
      AccRC: return counts.exists(addr) ? 32'(counts[addr]) : '0;
      AccW1C: return 32'(irq_status);
      AccUnit: return unit_built(target.index) ? unit_value[target.index][target.word] : '0;
      default: ;
    endcase
    case (target.kind)
      KId:         return IdValue;
      KFeature0:   return feature0_value();
      KFeature1:   return feature1_value();
      KStatus:     return {27'd0, frozen, wrapped, done, triggered, capturing};
      KWriteLine:  return 32'(write_line);
      KOldestLine: return 32'(oldest_line);
      KTrigLine:   return 32'(trig_line);
      KTrigCount:  return trig_count;
      KRecords:    return records;
      KBlockSeq:   return block_seq;
      KOffsetLo:   return offset[31:0];
      KOffsetHi:   return offset[63:32];
      KLineData:   return held_line[32*target.index+:32];
      KMinMargin:  return margin_word(target.index, target.word, unspecified);
      default:     return '0;
    endcase
  endfunction

  function automatic longint unsigned saturate(longint unsigned value);
    return value > CounterMax ? CounterMax : value;
  endfunction

  // a write in its completing clock, taking effect at the end of it
  logic [NumIrqs-1:0] irq_clear;

  function automatic void apply_write(logic [15:0] addr, logic [31:0] data);
    target_t target = decode(addr);
    case (access_of(target.kind))
      AccRW: begin
        logic [31:0] value = data & write_mask(target.kind);
        // the codec bit holds while capture is on
        if (target.kind == KCtrl && stored[addr][0]) begin
          if ((data[1] && Cfg.HasCodec) != stored[addr][1]) cov_codec_locked++;
          value[1] = stored[addr][1];
        end
        stored[addr] = value;
      end
      AccRC:   if (cleared.exists(addr)) cleared[addr] = 1'b1;
      AccW1C:  irq_clear = data[NumIrqs-1:0];
      AccUnit: if (unit_built(target.index)) unit_value[target.index][target.word] = data;
      default: ;
    endcase
  endfunction

  // transfers

  typedef enum int {
    BusIdle,
    BusCopy,
    BusWait,
    BusLast
  } bus_e;

  bus_e                           bus;
  logic            [        15:0] bus_addr;
  logic                           bus_write;
  logic            [        31:0] bus_value;
  bit                             bus_unspecified;
  bit                             trigger_lagging;
  logic                           exp_pready;
  logic                           exp_rd_req;
  logic                           exp_sw_trigger;
  logic            [NumRules-1:0] exp_min_clear;
  logic                           exp_irq;
  longint unsigned                cycle = 0;
  int unsigned                    checks;
  int unsigned                    mismatches;

  // scenario counts, each must be reached by the end of the run
  int unsigned                    cov_counter_meet;
  int unsigned                    cov_irq_meet;
  int unsigned                    cov_saturated;
  int unsigned                    cov_line_waits;
  int unsigned                    cov_line_wrap;
  int unsigned                    cov_hole_errors;
  int unsigned                    cov_unit_writes;
  int unsigned                    cov_first_cycle_access;
  int unsigned                    cov_reset_in_transfer;
  int unsigned                    cov_sw_trigger;
  int unsigned                    cov_trigger_lagging;
  int unsigned                    cov_min_clear;
  int unsigned                    cov_codec_locked;
  int unsigned                    cov_irq_high;

  task automatic check(string what, logic [63:0] got, logic [63:0] expected);
    checks++;
    if (got !== expected) begin
      mismatches++;
      $error("cycle %0d: %s is %h, expected %h", cycle, what, got, expected);
    end
  endtask

  function automatic logic [5:0] ctrl_bits();
    logic [5:0] value = stored['h10][5:0];
    return {value[0], value[1], value[2], value[3], value[4], value[5]};
  endfunction

  // one step of the model per clock
  always @(posedge clk) begin
    logic    [ NumIrqs-1:0] irq_event;
    logic                   next_pready;
    logic                   next_rd_req;
    logic                   next_sw_trigger;
    logic    [NumRules-1:0] next_min_clear;
    target_t                target;
    bit                     viol_added;

    cycle++;
    if (cycle > CycleLimit) $fatal(1, "watchdog: %0d clocks", cycle);

    if (!rst_n) begin
      model_reset();
      bus            = BusIdle;
      exp_pready     = 1'b0;
      exp_rd_req     = 1'b0;
      exp_sw_trigger = 1'b0;
      trigger_lagging = 1'b0;
      exp_min_clear  = '0;
      exp_irq        = 1'b0;
      check("pready in reset", 64'(rsp.pready), 0);
      check("pslverr in reset", 64'(rsp.pslverr), 0);
      check("irq_o in reset", 64'(irq), 0);
      check("rd_req_o in reset", 64'(rd_req), 0);
      check("sw_trigger_o in reset", 64'(sw_trigger), 0);
      check("min_clear_o in reset", 64'(min_clear), 0);
    end else begin
      // outputs of this clock
      check("pready", 64'(rsp.pready), 64'(exp_pready));
      check("irq_o", 64'(irq), 64'(exp_irq));
      check("rd_req_o", 64'(rd_req), 64'(exp_rd_req));
      check("sw_trigger_o", 64'(sw_trigger), 64'(exp_sw_trigger));
      if (trigger_lagging && sw_trigger) cov_trigger_lagging++;
      check("min_clear_o", 64'(min_clear), 64'(exp_min_clear));
      if (rd_req) check("rd_line_o", 64'(rd_line), 64'(stored['h40]));
      check("ctrl_o", 64'(ctrl), 64'(ctrl_bits()));
      check("pretrig_depth_o", 64'(pretrig_depth), 64'(stored['h24]));
      check("rule_enable_o", rule_enable, {stored['h304], stored['h300]});
      check("margin_mask_o", margin_mask, {stored['h30C], stored['h308]});
      for (int n = 0; n < MapTimingRegs; n++) begin
        if (timing[n] !== stored['h200+4*n][15:0]) begin
          check($sformatf("timing_o[%0d]", n), 64'(timing[n]), 64'(stored['h200+4*n]));
        end
      end
      if (irq) cov_irq_high++;
      if (sw_trigger) cov_sw_trigger++;
      if (min_clear != 0) cov_min_clear++;

      irq_clear       = '0;
      next_pready     = 1'b0;
      next_rd_req     = 1'b0;
      next_sw_trigger = 1'b0;
      next_min_clear  = '0;
      trigger_lagging = 1'b0;

      // a unit write strobe only in the completing clock of a write to an
      // aligned word of a built unit's window, which the unit decodes
      target = decode(bus_addr);
      for (int unit = 0; unit < NumUnitWindows; unit++) begin
        automatic bit expect_strobe = bus == BusLast && bus_write && in_window(bus_addr) &&
            bus_addr[1:0] == 2'b00 && (bus_addr - WindowBase) / WindowBytes == unit;
        if (!unit_built(unit)) continue;
        check($sformatf("unit %0d write strobe", unit), 64'(unit_req[unit].write),
              64'(expect_strobe));
        if (unit_req[unit].write) begin
          check("unit write address", 64'(unit_req[unit].addr),
                64'(((bus_addr - WindowBase) % WindowBytes) / 4));
          check("unit write data", 64'(unit_req[unit].wdata), 64'(req.pwdata));
          cov_unit_writes++;
        end
      end

      // transfer steps: a write completes in its first access clock, a read
      // and every window access one clock later, and LINE_DATA0 first waits
      // for the line copy
      case (bus)
        BusIdle: begin
          if (req.psel) begin
            bus_addr  = req.paddr;
            bus_write = req.pwrite;
            target    = decode(req.paddr);
            if (in_window(req.paddr) && req.paddr[1:0] == 2'b00) begin
              bus = BusWait;
            end else if (req.pwrite) begin
              bus         = BusLast;
              next_pready = 1'b1;
              // the trace buffer's capturing flag has no say in the pulse
              if (target.kind == KSwTrigger && req.pwdata[0]) begin
                next_sw_trigger = stored['h10][0];
                trigger_lagging = stored['h10][0] && !capturing;
              end
              if (target.kind == KMinMargin && target.word == 0 && Cfg.HasChecker) begin
                next_min_clear[target.index] = 1'b1;
              end
            end else if (target.kind == KLineData && target.index == 0) begin
              bus         = BusCopy;
              next_rd_req = 1'b1;
            end else begin
              bus = BusWait;
            end
          end
        end
        BusCopy: begin
          if (rd_ack) bus = BusWait;
          else next_rd_req = 1'b1;
        end
        BusWait: begin
          bus_value   = register_value(bus_addr, bus_unspecified);
          bus         = BusLast;
          next_pready = 1'b1;
        end
        BusLast: begin
          target = decode(bus_addr);
          check($sformatf("pslverr of %s %h", bus_write ? "write" : "read", bus_addr),
                64'(rsp.pslverr), 64'(target.kind == KHole));
          if (target.kind == KHole) cov_hole_errors++;
          if (bus_write) begin
            apply_write(bus_addr, req.pwdata);
          end else begin
            if (!bus_unspecified) check($sformatf("read of %h", bus_addr), 64'(rsp.prdata), 64'(bus_value));
            if (target.kind == KLineData && target.index == 15) begin
              if (stored['h40] == NumLines - 1) cov_line_wrap++;
              stored['h40] = (stored['h40] + 1) % NumLines;
            end
          end
          bus = BusIdle;
        end
        default: bus = BusIdle;
      endcase

      // Counters add the increments of the clock before. A clearing write
      // keeps the increment added with it.
      viol_added = 1'b0;
      foreach (counter_list[n]) begin
        automatic int addr = counter_list[n];
        if (cleared[addr] && added[addr] != 0) cov_counter_meet++;
        if (addr >= 'h400 && added[addr] != 0) viol_added = 1'b1;
        counts[addr]  = saturate((cleared[addr] ? 0 : counts[addr]) + added[addr]);
        if (counts[addr] == CounterMax) cov_saturated++;
        added[addr]   = increment_of(addr);
        cleared[addr] = 1'b0;
      end

      // interrupts: an event wins over a clearing write, and the violation
      // bit is set when a violation is counted
      irq_event = NumIrqs'({ring_threshold, drain_error, window_event, viol_added, gap_event,
                            done_event, trigger_event});
      if ((irq_clear & irq_event) != 0) cov_irq_meet++;
      irq_status     = (irq_status & ~irq_clear) | irq_event;
      exp_irq        = |(irq_status & stored['h1C][NumIrqs-1:0]);

      exp_pready     = next_pready;
      exp_rd_req     = next_rd_req;
      exp_sw_trigger = next_sw_trigger;
      exp_min_clear  = next_min_clear;
    end
  end

  // outputs while reset is asserted
  always @(negedge clk) begin
    if (!rst_n && cycle > 0) begin
      if (rsp.pready !== 1'b0 || irq !== 1'b0 || rd_req !== 1'b0 || sw_trigger !== 1'b0 ||
          min_clear !== '0) begin
        mismatches++;
        $error("outputs not at their reset values while in reset");
      end
    end
  end

  // line copies of the trace buffer
  int unsigned ack_delay;
  logic        copy_busy;
  int unsigned copies;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ack    <= 1'b0;
      rd_data   <= '0;
      copy_busy <= 1'b0;
    end else if (rd_ack) begin
      // the copied line follows the acknowledge and holds until the next copy
      logic [511:0] line;
      for (int word = 0; word < 16; word++) line[32*word+:32] = $urandom;
      rd_ack    <= 1'b0;
      copy_busy <= 1'b0;
      rd_data   <= line;
      held_line = line;
      copies++;
    end else if (rd_req) begin
      if (!copy_busy) begin
        copy_busy <= 1'b1;
        ack_delay = ($urandom_range(0, 7) == 0) ? $urandom_range(8, MaxAckDelay) :
            $urandom_range(0, 3);
        if (ack_delay > 0) cov_line_waits++;
      end
      if (ack_delay == 0) rd_ack <= 1'b1;
      else ack_delay--;
    end
  end

  // stimulus of the other units
  int unsigned traffic;
  int unsigned meet_percent;
  bit          capture_follow;
  logic        capture_before;

  always @(posedge clk) capture_before <= ctrl.capture;

  task automatic drive_quiet();
    skid_drop_inc  = '0;
    trace_drop_inc = '0;
    side_drop_inc  = '0;
    viol_inc       = '0;
    skipped_inc    = '0;
    gap_event      = 1'b0;
    trigger_event  = 1'b0;
    done_event     = 1'b0;
    window_event   = 1'b0;
    drain_error    = 1'b0;
    ring_threshold = 1'b0;
  endtask

  function automatic logic [7:0] random_inc(int unsigned width);
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick == 0) return 8'((1 << width) - 1);
    return 8'($urandom_range(1, (1 << width) - 1));
  endfunction

  // Driven a little after the falling edge, when the requester has set up
  // the transfer of this clock.
  always @(negedge clk) begin
    target_t target;
    #0.2;
    if (!rst_n) begin
      drive_quiet();
    end else begin
      drive_quiet();
      if (traffic > 0) begin
        for (int s = 0; s < Cfg.NumSubch; s++) begin
          if ($urandom_range(0, 99) < traffic) skid_drop_inc[s] = 4'(random_inc(4));
          if ($urandom_range(0, 99) < traffic) trace_drop_inc[s] = random_inc(8);
        end
        if ($urandom_range(0, 99) < traffic) side_drop_inc = random_inc(8);
        if ($urandom_range(0, 99) < traffic) skipped_inc = 16'($urandom_range(1, 65535));
        for (int rule = 0; rule < NumRules; rule++) begin
          if ($urandom_range(0, 999) < traffic) viol_inc[rule] = random_inc(8);
        end
        gap_event     = $urandom_range(0, 199) < traffic;
        trigger_event = $urandom_range(0, 199) < traffic;
        done_event    = $urandom_range(0, 199) < traffic;
        window_event  = $urandom_range(0, 199) < traffic;
        drain_error   = $urandom_range(0, 199) < traffic;
        ring_threshold = $urandom_range(0, 199) < traffic;
      end

      // an increment that the counter takes in the clock of a clearing write
      if (req.psel && !req.penable && req.pwrite && $urandom_range(0, 99) < meet_percent) begin
        target = decode(req.paddr);
        case (target.kind)
          KSkidDrops:
          if (target.index < Cfg.NumSubch) skid_drop_inc[target.index] = 4'(random_inc(4));
          KTraceDrops:
          if (target.index < Cfg.NumSubch) trace_drop_inc[target.index] = random_inc(8);
          KSideDrops: side_drop_inc = random_inc(8);
          KSkippedChecks: skipped_inc = 16'($urandom_range(1, 65535));
          KViolCount: viol_inc[target.index] = random_inc(8);
          KIrqStatus: if (req.pwdata[3]) viol_inc[$urandom_range(0, NumRules-1)] = 8'd1;
          default: ;
        endcase
      end

      // an interrupt event in the clock of a clearing write
      if (rsp.pready && req.psel && req.pwrite && $urandom_range(0, 99) < meet_percent) begin
        target = decode(req.paddr);
        if (target.kind == KIrqStatus) begin
          trigger_event = req.pwdata[0];
          done_event    = req.pwdata[1];
          gap_event     = req.pwdata[2];
          window_event  = req.pwdata[4];
          drain_error   = req.pwdata[5];
          ring_threshold = req.pwdata[6];
        end
      end

      // status and pointers of the trace buffer
      if ($urandom_range(0, 49) == 0) begin
        {frozen, wrapped, done, triggered, capturing} = 5'($urandom);
        write_line                                    = 20'($urandom);
        oldest_line                                   = 20'($urandom);
        trig_line                                     = 20'($urandom);
        trig_count                                    = $urandom;
        records                                       = $urandom;
        block_seq                                     = $urandom;
        offset                                        = {$urandom, $urandom} & TsMask;
        stamp_itime                                   = {$urandom, $urandom};
        stamp_ts                                      = (stamp_itime + offset) & TsMask;
      end

      // The trace buffer's flag rises in the second clock after the access
      // clock of the write that sets CTRL.capture.
      if (capture_follow) capturing = capture_before;

      if ($urandom_range(0, 9) == 0) begin
        int rule;
        logic [127:0] bits;
        rule = $urandom_range(0, NumRules - 1);
        bits = {$urandom, $urandom, $urandom, $urandom};
        min_margin[rule] = bits[$bits(pd_margin_t)-1:0];
        min_margin[rule].valid = $urandom_range(0, 3) != 0;
      end
    end
  end

  // requester
  task automatic apb_transfer(input logic write, input logic [15:0] addr, input logic [31:0] data,
                              input bit abandon_on_reset);
    req.psel    = 1'b1;
    req.penable = 1'b0;
    req.paddr   = addr;
    req.pwrite  = write;
    req.pwdata  = write ? data : $urandom;
    req.pstrb   = 4'($urandom);
    req.pprot   = 3'($urandom);
    @(negedge clk);
    req.penable = 1'b1;
    while (!rsp.pready) begin
      @(negedge clk);
      if (!rst_n && abandon_on_reset) begin
        req.psel    = 1'b0;
        req.penable = 1'b0;
        return;
      end
    end
    @(negedge clk);
    req.psel    = 1'b0;
    req.penable = 1'b0;
  endtask

  task automatic apb_write(logic [15:0] addr, logic [31:0] data);
    apb_transfer(1'b1, addr, data, 1'b0);
  endtask

  task automatic apb_read(logic [15:0] addr);
    apb_transfer(1'b0, addr, '0, 1'b0);
  endtask

  task automatic idle(int unsigned clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic random_idle();
    if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
  endtask

  // counter preload, for saturation within a short run
  typedef enum int {
    PreSkid,
    PreTrace,
    PreSide,
    PreSkipped,
    PreViol
  } preload_e;

  event            preload_event;
  preload_e        preload_kind;
  int              preload_index;
  logic     [31:0] preload_value;

  for (genvar s = 0; s < Cfg.NumSubch; s++) begin : g_preload_subch
    always @(preload_event) begin
      if (preload_kind == PreSkid && preload_index == s)
        dut.u_counters.gen_subch[s].u_skid_drops.count_q = preload_value;
      if (preload_kind == PreTrace && preload_index == s)
        dut.u_counters.gen_subch[s].u_trace_drops.count_q = preload_value;
    end
  end

  always @(preload_event) begin
    if (preload_kind == PreSide) dut.u_counters.u_side_drops.count_q = preload_value;
  end

  if (Cfg.HasChecker) begin : g_preload_checker
    always @(preload_event) begin
      if (preload_kind == PreSkipped)
        dut.u_counters.gen_checker.u_skipped_checks.count_q = preload_value;
    end
    for (genvar rule = 0; rule < NumRules; rule++) begin : g_rule
      always @(preload_event) begin
        if (preload_kind == PreViol && preload_index == rule)
          dut.u_counters.gen_checker.gen_rule[rule].u_viol_count.count_q = preload_value;
      end
    end
  end

  // called between clock edges; the model follows in the same moment
  task automatic preload(preload_e kind, int index, logic [31:0] value);
    preload_kind  = kind;
    preload_index = index;
    preload_value = value;
    ->preload_event;
    // let the depositing processes run before the next preload
    #0.001;
    case (kind)
      PreSkid:    counts['h100+4*index] = value;
      PreTrace:   counts['h120+4*index] = value;
      PreSide:    counts['h140] = value;
      PreSkipped: counts['h310] = value;
      PreViol:    counts['h400+4*index] = value;
      default: ;
    endcase
  endtask

  // reset, released between clock edges
  task automatic apply_reset(int unsigned clocks);
    #0.3;
    if (req.psel) cov_reset_in_transfer++;
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
  endtask

  // sequences
  task automatic read_all_registers();
    foreach (register_addrs[n]) begin
      apb_read(register_addrs[n]);
      random_idle();
    end
  endtask

  task automatic check_header();
    string names[] = '{
        "ID",
        "FEATURE0",
        "FEATURE1",
        "CTRL",
        "STATUS",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "SW_TRIGGER",
        "PRETRIG_DEPTH",
        "WRITE_LINE",
        "OLDEST_LINE",
        "TRIG_LINE",
        "TRIG_COUNT",
        "READ_LINE",
        "RECORDS",
        "BLOCK_SEQ",
        "TIME_OFFSET_LO",
        "TIME_OFFSET_HI",
        "SIDE_DROPS",
        "RULE_ENABLE_LO",
        "RULE_ENABLE_HI",
        "MARGIN_MASK_LO",
        "MARGIN_MASK_HI",
        "SKIPPED_CHECKS"
    };
    kind_e kinds[] = '{
        KId,
        KFeature0,
        KFeature1,
        KCtrl,
        KStatus,
        KIrqStatus,
        KIrqEnable,
        KSwTrigger,
        KPretrigDepth,
        KWriteLine,
        KOldestLine,
        KTrigLine,
        KTrigCount,
        KReadLine,
        KRecords,
        KBlockSeq,
        KOffsetLo,
        KOffsetHi,
        KSideDrops,
        KRuleEnableLo,
        KRuleEnableHi,
        KMarginMaskLo,
        KMarginMaskHi,
        KSkippedChecks
    };
    logic [31:0] fields[] = '{
        0,
        '1,
        32'h0fff_ffff,
        32'h3f,
        32'h1f,
        32'h7f,
        32'h7f,
        32'h1,
        32'hff_ffff,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        '1,
        '1,
        32'h7ff,
        '1,
        32'h7ff,
        '1
    };
    foreach (names[n]) begin
      int unsigned header_offset;
      header_offset = tb_regs_header_offset(names[n], 0);
      check({"header offset of ", names[n]}, 64'(kind_of(16'(header_offset))), 64'(kinds[n]));
      check({"header fields of ", names[n]}, 64'(tb_regs_header_fields(names[n])), 64'(fields[n]));
    end
    for (int n = 0; n < 16; n++) begin
      check("header LINE_DATA", 64'(tb_regs_header_offset("LINE_DATA", n)), 64'(16'h0080 + 4 * n));
    end
    for (int n = 0; n < MaxSubch; n++) begin
      check("header SKID_DROPS", 64'(tb_regs_header_offset("SKID_DROPS", n)),
            64'(16'h0100 + 4 * n));
      check("header TRACE_DROPS", 64'(tb_regs_header_offset("TRACE_DROPS", n)),
            64'(16'h0120 + 4 * n));
    end
    for (int n = 0; n < NumTimingRegs; n++) begin
      check("header TIMING", 64'(tb_regs_header_offset("TIMING", n)), 64'(16'h0200 + 4 * n));
    end
    for (int n = 0; n < NumRules; n++) begin
      check("header VIOL_COUNT", 64'(tb_regs_header_offset("VIOL_COUNT", n)),
            64'(16'h0400 + 4 * n));
      check("header MIN_MARGIN_VALUE", 64'(tb_regs_header_offset("MIN_MARGIN_VALUE", n)),
            64'(16'h0600 + 16 * n));
      check("header MIN_MARGIN_LOCATION", 64'(tb_regs_header_offset("MIN_MARGIN_LOCATION", n)),
            64'(16'h0604 + 16 * n));
      check("header MIN_MARGIN_TS_LO", 64'(tb_regs_header_offset("MIN_MARGIN_TS_LO", n)),
            64'(16'h0608 + 16 * n));
      check("header MIN_MARGIN_TS_HI", 64'(tb_regs_header_offset("MIN_MARGIN_TS_HI", n)),
            64'(16'h060c + 16 * n));
    end
    check("header past the last rule", 64'(tb_regs_header_offset("VIOL_COUNT", NumRules)),
          64'(32'hffff_ffff));
    check("header fields of TIMING", 64'(tb_regs_header_fields("TIMING")), 64'(32'hffff));
    check("header fields of MIN_MARGIN_LOCATION", 64'(tb_regs_header_fields("MIN_MARGIN_LOCATION")),
          64'(32'hfff));
    check("header ID_VALUE", 64'(tb_regs_header_constant("ID_VALUE")), 64'(IdValue));
    check("header MIN_MARGIN_NONE", 64'(tb_regs_header_constant("MIN_MARGIN_NONE")), 64'(NoMargin));
    check("header RULE_COUNT", 64'(tb_regs_header_constant("RULE_COUNT")), 64'(NumRules));
    check("header TIMING_COUNT", 64'(tb_regs_header_constant("TIMING_COUNT")), 64'(NumTimingRegs));
    check("header RULE_CSL", 64'(tb_regs_header_constant("RULE_CSL")), 64'(R_CSL));
    check("header TIMING_TCSL", 64'(tb_regs_header_constant("TIMING_TCSL")), 64'(T_CSL));
  endtask

  task automatic write_patterns();
    logic [31:0] patterns[4];
    foreach (register_addrs[n]) begin
      patterns = '{32'hffff_ffff, 32'h0000_0000, $urandom, 32'ha5a5_5a5a};
      foreach (patterns[p]) begin
        // SW_TRIGGER and LINE_DATA are left to their own sequences
        if (kind_of(register_addrs[n]) inside {KSwTrigger}) continue;
        apb_write(register_addrs[n], patterns[p]);
        random_idle();
        apb_read(register_addrs[n]);
      end
    end
  endtask

  task automatic sweep_holes();
    foreach (hole_addrs[n]) begin
      apb_write(hole_addrs[n], $urandom);
      apb_read(hole_addrs[n]);
    end
    repeat (200) begin
      logic [15:0] addr;
      addr = 16'($urandom_range(16'h1000, 16'hffff));
      if ($urandom_range(0, 1) == 1) addr[1:0] = 2'b00;
      if (kind_of(addr) != KHole) continue;
      apb_write(addr, $urandom);
      apb_read(addr);
    end
    foreach (register_addrs[n]) begin
      logic [15:0] addr;
      if ($urandom_range(0, 3) != 0) continue;
      addr = register_addrs[n] | 16'($urandom_range(1, 3));
      apb_write(addr, $urandom);
      apb_read(addr);
    end
  endtask

  task automatic read_lines(int unsigned lines);
    repeat (lines) begin
      if ($urandom_range(0, 3) == 0) apb_write(16'h0040, $urandom);
      else if ($urandom_range(0, 7) == 0) apb_write(16'h0040, NumLines - 1);
      for (int word = 0; word < 16; word++) begin
        apb_read(16'h0080 + 16'(4 * word));
        if ($urandom_range(0, 5) == 0) apb_read(16'h0040);
      end
      // out of order
      repeat (4) apb_read(16'h0080 + 16'(4 * $urandom_range(0, 15)));
    end
  endtask

  task automatic saturate_counters();
    // the counters' own assertions see a deposit as a lost count
    $assertkill(0, dut.u_counters);
    for (int s = 0; s < Cfg.NumSubch; s++) begin
      preload(PreSkid, s, 32'hffff_fff0);
      preload(PreTrace, s, 32'hffff_ff00);
    end
    preload(PreSide, 0, 32'hffff_fe00);
    if (Cfg.HasChecker) begin
      preload(PreSkipped, 0, 32'hfffc_0000);
      for (int rule = 0; rule < NumRules; rule++) preload(PreViol, rule, 32'hffff_ffc0 + rule);
    end
    idle(2);
    $asserton(0, dut.u_counters);
    idle(200);
    foreach (register_addrs[n]) begin
      if (kind_of(
              register_addrs[n]
          ) inside {KSkidDrops, KTraceDrops, KSideDrops, KSkippedChecks, KViolCount}) begin
        apb_read(register_addrs[n]);
        if ($urandom_range(0, 2) == 0) apb_write(register_addrs[n], $urandom);
      end
    end
  endtask

  task automatic capture_and_triggers();
    repeat (20) begin
      apb_write(16'h0010, $urandom);
      apb_read(16'h0010);
      apb_write(16'h0020, $urandom);
      apb_write(16'h0020, 32'h1);
      apb_write(16'h0010, $urandom | 32'h1);
      apb_write(16'h0010, $urandom);
      apb_read(16'h0010);
      if (Cfg.HasChecker) begin
        int rule;
        rule = $urandom_range(0, NumRules - 1);
        apb_write(16'(16'h0600 + 16 * rule + 4 * $urandom_range(0, 3)), $urandom);
        apb_write(16'(16'h0600 + 16 * rule), $urandom);
        apb_read(16'(16'h0600 + 16 * rule + 4 * $urandom_range(0, 3)));
      end
    end
  endtask

  // triggers around a capture start, the nearest to it that the APB allows
  task automatic triggers_at_start();
    capture_follow = 1'b1;
    repeat (8) begin
      apb_write(16'h0010, $urandom & ~32'h1);
      idle($urandom_range(1, 3));
      apb_write(16'h0020, 32'h1);
      apb_write(16'h0010, $urandom | 32'h1);
      apb_write(16'h0020, 32'h1);
      apb_write(16'h0020, 32'h1);
      random_idle();
      apb_read(16'h0014);
    end
    capture_follow = 1'b0;
  endtask

  task automatic irq_sequence();
    repeat (100) begin
      apb_write(16'h001c, $urandom);
      idle($urandom_range(0, 6));
      apb_read(16'h0018);
      apb_write(16'h0018, $urandom);
      apb_read(16'h0018);
    end
  endtask

  task automatic random_transfers(int unsigned count);
    repeat (count) begin
      logic [15:0] addr;
      int unsigned pick;
      pick = $urandom_range(0, 99);
      if (pick < 80) addr = register_addrs[$urandom_range(0, register_addrs.size()-1)];
      else if (pick < 90) addr = hole_addrs[$urandom_range(0, hole_addrs.size()-1)];
      else addr = 16'($urandom);
      if (kind_of(addr) == KSwTrigger || $urandom_range(0, 1) == 1) apb_write(addr, $urandom);
      else apb_read(addr);
      random_idle();
    end
  endtask

  // reset in a transfer; the requester either abandons it or carries it over
  task automatic reset_in_transfer(bit abandon, bit line_read);
    logic [15:0] addr;
    addr = line_read ? 16'h0080 : register_addrs[$urandom_range(0, register_addrs.size()-1)];
    fork
      apb_transfer(line_read ? 1'b0 : 1'($urandom), addr, $urandom, abandon);
      begin
        idle($urandom_range(1, 3));
        apply_reset($urandom_range(1, 3));
        if (!abandon) rst_n = 1'b1;
      end
    join
    if (rst_n) return;
    // released together with a setup phase
    rst_n = 1'b1;
    cov_first_cycle_access++;
    apb_read(16'h0000);
  endtask

  task automatic setup_in_reset();
    apply_reset(2);
    fork
      apb_read(register_addrs[$urandom_range(0, register_addrs.size()-1)]);
      begin
        idle(1);
        rst_n = 1'b1;
      end
    join
  endtask

  // test
  initial begin
    // a falling edge at the start, so that every register sees the reset
    rst_n = 1'b1;
    #0.1;
    rst_n                                                                            = 1'b0;
    req                                                                              = '0;
    rd_ack                                                                           = 1'b0;
    rd_data                                                                          = '0;
    copies                                                                           = 0;
    ack_delay                                                                        = 0;
    copy_busy                                                                        = 1'b0;
    traffic                                                                          = 0;
    capture_follow                                                                   = 1'b0;
    meet_percent                                                                     = 0;
    cycle                                                                            = 0;
    checks                                                                           = 0;
    mismatches                                                                       = 0;
    {frozen, wrapped, done, triggered, capturing}                                    = '0;
    write_line                                                                       = '0;
    oldest_line                                                                      = '0;
    trig_line                                                                        = '0;
    trig_count                                                                       = '0;
    records                                                                          = '0;
    block_seq                                                                        = '0;
    offset                                                                           = '0;
    stamp_itime                                                                      = '0;
    stamp_ts                                                                         = '0;
    min_margin                                                                       = '0;
    bus                                                                              = BusIdle;
    exp_pready                                                                       = 1'b0;
    exp_rd_req                                                                       = 1'b0;
    exp_irq                                                                          = 1'b0;
    exp_sw_trigger                                                                   = 1'b0;
    exp_min_clear                                                                    = '0;
    {cov_counter_meet, cov_irq_meet, cov_saturated, cov_line_waits, cov_line_wrap}   = '0;
    {cov_hole_errors, cov_first_cycle_access, cov_reset_in_transfer, cov_sw_trigger} = '0;
    cov_trigger_lagging                                                              = 0;
    {cov_min_clear, cov_codec_locked, cov_irq_high, cov_unit_writes}                 = '0;
    drive_quiet();
    model_reset();
    build_address_lists();

    check_header();

    // first clock after reset, with capture on for the trigger paths
    idle(3);
    rst_n = 1'b1;
    cov_first_cycle_access++;
    apb_read(16'h0000);

    $display("tb_regs: reset values");
    read_all_registers();

    $display("tb_regs: write masks");
    traffic = 0;
    write_patterns();

    $display("tb_regs: holes");
    sweep_holes();
    read_all_registers();

    $display("tb_regs: counters and interrupts");
    traffic      = 20;
    meet_percent = 60;
    irq_sequence();
    random_transfers(500);
    saturate_counters();

    $display("tb_regs: capture, triggers and minimum clears");
    triggers_at_start();
    capturing = 1'b1;
    capture_and_triggers();

    $display("tb_regs: line reads");
    read_lines(40);

    $display("tb_regs: resets");
    repeat (6) begin
      reset_in_transfer($urandom_range(0, 1) == 1, 1'b0);
      reset_in_transfer($urandom_range(0, 1) == 1, 1'b1);
      setup_in_reset();
      random_transfers(20);
    end

    $display("tb_regs: random");
    traffic = 10;
    repeat (4) begin
      random_transfers(1000);
      read_lines(5);
      capture_and_triggers();
    end
    traffic = 0;
    idle(5);
    read_all_registers();

    // every scenario reached
    check("scenario: counter clear meets an event", 64'(cov_counter_meet > 0), 1);
    check("scenario: IRQ_STATUS clear meets an event", 64'(cov_irq_meet > 0), 1);
    check("scenario: counter saturated", 64'(cov_saturated > 0), 1);
    check("scenario: line copy waits", 64'(cov_line_waits > 0), 1);
    check("scenario: READ_LINE wraps", 64'(cov_line_wrap > 0), 1);
    check("scenario: hole error", 64'(cov_hole_errors > 0), 1);
    check("scenario: unit window write", 64'(cov_unit_writes > 0), 1);
    check("scenario: access in the first clock after reset", 64'(cov_first_cycle_access > 1), 1);
    check("scenario: reset in a transfer", 64'(cov_reset_in_transfer > 0), 1);
    check("scenario: software trigger pulse", 64'(cov_sw_trigger > 0), 1);
    check("scenario: trigger before the capturing flag rises", 64'(cov_trigger_lagging > 0), 1);
    check("scenario: interrupt raised", 64'(cov_irq_high > 0), 1);
    if (Cfg.HasChecker) check("scenario: minimum clear pulse", 64'(cov_min_clear > 0), 1);
    if (Cfg.HasCodec) check("scenario: codec write while capturing", 64'(cov_codec_locked > 0), 1);

    $display("tb_regs: %0d clocks, %0d checks, %0d line copies, %0d transfers", cycle, checks,
             copies, u_apb_checker.transfers);
    $display("tb_regs: meets %0d counter, %0d interrupt; %0d saturated counter clocks",
             cov_counter_meet, cov_irq_meet, cov_saturated);
    if (mismatches == 0) $display("tb_regs: PASS");
    else $error("tb_regs: FAIL, %0d mismatches", mismatches);
    $finish;
  end

endmodule
