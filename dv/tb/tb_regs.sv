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
    .offset_i        (offset),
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
  // which answers from its address alone and takes the write strobe.
  localparam int unsigned UnitStandIns = 8;
  logic [NumUnitWindows-1:0][UnitStandIns-1:0][31:0] unit_regs;

  always_comb begin
    for (int unit = 0; unit < NumUnitWindows; unit++) begin
      unit_rsp[unit].hit   = unit_req[unit].addr < UnitAddrWidth'(UnitStandIns);
      unit_rsp[unit].rdata = unit_rsp[unit].hit ?
          unit_regs[unit][unit_req[unit].addr[2:0]] : 32'hdead_beef;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_regs <= '0;
    end else begin
      for (int unit = 0; unit < NumUnitWindows; unit++) begin
        if (unit_req[unit].write) unit_regs[unit][unit_req[unit].addr[2:0]] <= unit_req[unit].wdata;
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
  function automatic target_t decode(logic [15:0] addr);
    target_t target;
    target = '{kind: KHole, index: 0, word: 0};
    if (addr[1:0] != 2'b00) return target;
    case (addr)
      16'h0000: target.kind = KId;
      16'h0004: target.kind = KFeature0;
      16'h0008: target.kind = KFeature1;
      16'h0010: target.kind = KCtrl;
      16'h0014: target.kind = KStatus;
      16'h0018: target.kind = KIrqStatus;
      16'h001c: target.kind = KIrqEnable;
      16'h0020: target.kind = KSwTrigger;
      16'h0024: target.kind = KPretrigDepth;
      16'h0030: target.kind = KWriteLine;
      16'h0034: target.kind = KOldestLine;
      16'h0038: target.kind = KTrigLine;
      16'h003c: target.kind = KTrigCount;
      16'h0040: target.kind = KReadLine;
      16'h0044: target.kind = KRecords;
      16'h0048: target.kind = KBlockSeq;
      16'h0050: target.kind = KOffsetLo;
      16'h0054: target.kind = KOffsetHi;
      16'h0140: target.kind = KSideDrops;
      16'h0300: target.kind = KRuleEnableLo;
      16'h0304: target.kind = KRuleEnableHi;
      16'h0308: target.kind = KMarginMaskLo;
      16'h030c: target.kind = KMarginMaskHi;
      16'h0310: target.kind = KSkippedChecks;
      default: begin
        if (addr >= 16'h0080 && addr <= 16'h00bc) begin
          target.kind  = KLineData;
          target.index = (addr - 16'h0080) / 4;
        end else if (addr >= 16'h0100 && addr <= 16'h011c) begin
          target.kind  = KSkidDrops;
          target.index = (addr - 16'h0100) / 4;
        end else if (addr >= 16'h0120 && addr <= 16'h013c) begin
          target.kind  = KTraceDrops;
          target.index = (addr - 16'h0120) / 4;
        end else if (addr >= 16'h0200 && addr < 16'h0200 + 4 * NumTimingRegs) begin
          target.kind  = KTiming;
          target.index = (addr - 16'h0200) / 4;
        end else if (addr >= 16'h0400 && addr < 16'h0400 + 4 * NumRules) begin
          target.kind  = KViolCount;
          target.index = (addr - 16'h0400) / 4;
        end else if (addr >= 16'h0600 && addr < 16'h0600 + 16 * NumRules) begin
          target.kind  = KMinMargin;
          target.index = (addr - 16'h0600) / 16;
          target.word  = ((addr - 16'h0600) / 4) % 4;
        end else if (addr >= UnitRegBase && addr < UnitRegBase + 4 * UnitRegWords * NumUnitWindows &&
                     (addr - UnitRegBase) % (4 * UnitRegWords) < 4 * UnitStandIns) begin
          target.kind  = KUnit;
          target.index = (addr - UnitRegBase) / (4 * UnitRegWords);
          target.word  = ((addr - UnitRegBase) % (4 * UnitRegWords)) / 4;
        end
      end
    endcase
    return target;
  endfunction

  function automatic kind_e kind_of(logic [15:0] addr);
    target_t target;
    target = decode(addr);
    return target.kind;
  endfunction

  logic [15:0] register_addrs[$];
  logic [15:0] hole_addrs[$];

  function automatic void build_address_lists();
    register_addrs.delete();
    hole_addrs.delete();
    for (int addr = 0; addr < 16'h1000; addr += 4) begin
      if (kind_of(16'(addr)) == KHole) hole_addrs.push_back(16'(addr));
      else register_addrs.push_back(16'(addr));
    end
    // the stand-in registers of every unit window and the word after them
    for (int unit = 0; unit < NumUnitWindows; unit++) begin
      for (int word = 0; word <= UnitStandIns; word++) begin
        logic [15:0] addr;
        addr = 16'(UnitRegBase + unit * 4 * UnitRegWords + 4 * word);
        if (kind_of(addr) == KHole) hole_addrs.push_back(addr);
        else register_addrs.push_back(addr);
      end
    end
  endfunction

  // register model
  logic            [         5:0] m_ctrl;
  logic            [ NumIrqs-1:0] m_irq_status;
  logic            [ NumIrqs-1:0] m_irq_enable;
  logic            [31:0]         m_unit          [NumUnitWindows][UnitStandIns];
  logic            [        23:0] m_pretrig;
  int unsigned                    m_read_line;
  logic            [        15:0] m_timing      [NumTimingRegs];
  logic            [NumRules-1:0] m_rule_enable;
  logic            [NumRules-1:0] m_margin_mask;
  longint unsigned                m_skid        [     MaxSubch];
  longint unsigned                m_trace       [     MaxSubch];
  longint unsigned                m_side;
  longint unsigned                m_skipped;
  longint unsigned                m_viol        [     NumRules];

  // increments and violations of the clock before
  longint unsigned                p_skid        [     MaxSubch];
  longint unsigned                p_trace       [     MaxSubch];
  longint unsigned                p_side;
  longint unsigned                p_skipped;
  longint unsigned                p_viol        [     NumRules];
  logic                           p_viol_any;

  localparam logic [5:0] CtrlWritable = 6'b01_0001 | (6'(Cfg.HasCodec) << 1) |
      (6'(Cfg.HasChecker) << 2) | (6'(Cfg.HasStats) << 3) | (6'(Cfg.HasAxiDrain) << 5);

  function automatic logic [31:0] feature0_value();
    logic [31:0] value;
    value = Cfg.NumSubch - 1;
    value |= (Cfg.NumRanks - 1) << 4;
    value |= (Cfg.NumBankGroups - 1) << 8;
    value |= 32'(Cfg.NumBanksPerGroup == 4) << 11;
    value |= Cfg.TsWidth << 12;
    value |= (Cfg.TrigStates - 1) << 19;
    value |= (Cfg.TrigComparators - 1) << 23;
    value |= 32'(Cfg.HasCodec) << 28;
    value |= 32'(Cfg.HasChecker) << 29;
    value |= 32'(Cfg.HasStats) << 30;
    value |= 32'(Cfg.HasAxiDrain) << 31;
    return value;
  endfunction

  function automatic logic [31:0] feature1_value();
    logic [31:0] value;
    int unsigned code;
    code  = Cfg.AxiDataWidth == 128 ? 0 : Cfg.AxiDataWidth == 256 ? 1 : 2;
    value = Cfg.TopK;
    value |= Cfg.VictimDepth << 7;
    value |= Cfg.BufferKiB << 11;
    value |= code << 22;
    value |= RecordLanes << 24;
    return value;
  endfunction

  function automatic void model_reset();
    m_ctrl        = '0;
    m_irq_status  = '0;
    m_irq_enable  = '0;
    m_pretrig     = '0;
    m_read_line   = 0;
    m_rule_enable = Cfg.HasChecker ? '1 : '0;
    m_margin_mask = Cfg.HasChecker ? '1 : '0;
    m_side        = 0;
    m_skipped     = 0;
    foreach (m_timing[n]) m_timing[n] = '0;
    foreach (m_unit[unit, word]) m_unit[unit][word] = '0;
    foreach (m_skid[n]) m_skid[n] = 0;
    foreach (m_trace[n]) m_trace[n] = 0;
    foreach (m_viol[n]) m_viol[n] = 0;
    foreach (p_skid[n]) p_skid[n] = 0;
    foreach (p_trace[n]) p_trace[n] = 0;
    foreach (p_viol[n]) p_viol[n] = 0;
    p_side     = 0;
    p_skipped  = 0;
    p_viol_any = 1'b0;
  endfunction

  function automatic logic [31:0] margin_word(int rule, int word);
    pd_margin_t entry;
    entry = min_margin[rule];
    if (!Cfg.HasChecker) return '0;
    if (!entry.valid) return word == 0 ? NoMargin : '0;
    case (word)
      0: return 32'(signed'(entry.margin));
      1:
      return 32'(entry.subch) | (32'(entry.rank) << 3) | (32'(entry.bg) << 7) |
                (32'(entry.bank) << 10);
      2: return entry.ts[31:0];
      default: return entry.ts[63:32];
    endcase
  endfunction

  // value of a register from the model and the inputs of this clock
  function automatic logic [31:0] model_read(logic [15:0] addr);
    target_t target;
    target = decode(addr);
    case (target.kind)
      KId:            return IdValue;
      KFeature0:      return feature0_value();
      KFeature1:      return feature1_value();
      KCtrl:          return 32'(m_ctrl);
      KStatus:        return {27'd0, frozen, wrapped, done, triggered, capturing};
      KIrqStatus:     return 32'(m_irq_status);
      KIrqEnable:     return 32'(m_irq_enable);
      KSwTrigger:     return '0;
      KPretrigDepth:  return 32'(m_pretrig);
      KWriteLine:     return 32'(write_line);
      KOldestLine:    return 32'(oldest_line);
      KTrigLine:      return 32'(trig_line);
      KTrigCount:     return trig_count;
      KReadLine:      return m_read_line;
      KRecords:       return records;
      KBlockSeq:      return block_seq;
      KOffsetLo:      return offset[31:0];
      KOffsetHi:      return offset[63:32];
      KLineData:      return rd_data[32*target.index+:32];
      KSkidDrops:     return target.index < Cfg.NumSubch ? 32'(m_skid[target.index]) : '0;
      KTraceDrops:    return target.index < Cfg.NumSubch ? 32'(m_trace[target.index]) : '0;
      KSideDrops:     return 32'(m_side);
      KTiming:        return 32'(m_timing[target.index]);
      KRuleEnableLo:  return m_rule_enable[31:0];
      KRuleEnableHi:  return 32'(m_rule_enable[NumRules-1:32]);
      KMarginMaskLo:  return m_margin_mask[31:0];
      KMarginMaskHi:  return 32'(m_margin_mask[NumRules-1:32]);
      KSkippedChecks: return 32'(m_skipped);
      KViolCount:     return 32'(m_viol[target.index]);
      KMinMargin:     return margin_word(target.index, target.word);
      KUnit:          return m_unit[target.index][target.word];
      default:        return '0;
    endcase
  endfunction

  function automatic longint unsigned saturate(longint unsigned value);
    return value > CounterMax ? CounterMax : value;
  endfunction

  // transfer tracking, as the specification times it
  typedef enum int {
    TrIdle,
    TrSample,
    TrLineWait,
    TrRespond
  } transfer_e;

  transfer_e                      tr_state;
  logic            [        15:0] tr_addr;
  logic                           tr_write;
  logic            [        31:0] tr_expected;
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

  // clears requested by the write of this clock
  logic               clear_skid    [MaxSubch];
  logic               clear_trace   [MaxSubch];
  logic               clear_side;
  logic               clear_skipped;
  logic               clear_viol    [NumRules];
  logic [NumIrqs-1:0] irq_clear;

  function automatic void apply_write(logic [15:0] addr, logic [31:0] data);
    target_t target;
    target = decode(addr);
    case (target.kind)
      KUnit: m_unit[target.index][target.word] = data;
      KCtrl: begin
        logic [5:0] next;
        next = data[5:0] & CtrlWritable;
        if (m_ctrl[0]) next[1] = m_ctrl[1];
        if (m_ctrl[0] && (data[1] & Cfg.HasCodec) != m_ctrl[1]) cov_codec_locked++;
        m_ctrl = next;
      end
      KIrqStatus:     irq_clear = data[NumIrqs-1:0];
      KIrqEnable:     m_irq_enable = data[NumIrqs-1:0];
      KPretrigDepth:  m_pretrig = data[23:0];
      KReadLine:      m_read_line = data % NumLines;
      KSkidDrops:     if (target.index < Cfg.NumSubch) clear_skid[target.index] = 1'b1;
      KTraceDrops:    if (target.index < Cfg.NumSubch) clear_trace[target.index] = 1'b1;
      KSideDrops:     clear_side = 1'b1;
      KTiming:        if (Cfg.HasChecker) m_timing[target.index] = data[15:0];
      KRuleEnableLo:  if (Cfg.HasChecker) m_rule_enable[31:0] = data;
      KRuleEnableHi:  if (Cfg.HasChecker) m_rule_enable[NumRules-1:32] = data[NumRules-33:0];
      KMarginMaskLo:  if (Cfg.HasChecker) m_margin_mask[31:0] = data;
      KMarginMaskHi:  if (Cfg.HasChecker) m_margin_mask[NumRules-1:32] = data[NumRules-33:0];
      KSkippedChecks: if (Cfg.HasChecker) clear_skipped = 1'b1;
      KViolCount:     if (Cfg.HasChecker) clear_viol[target.index] = 1'b1;
      default:        ;
    endcase
  endfunction

  // the monitor: one step of the model per clock
  always @(posedge clk) begin
    logic    [ NumIrqs-1:0] irq_event;
    logic                   next_pready;
    logic                   next_rd_req;
    logic                   next_sw_trigger;
    logic    [NumRules-1:0] next_min_clear;
    target_t                target;

    cycle++;
    if (cycle > CycleLimit) $fatal(1, "watchdog: %0d clocks", cycle);

    if (!rst_n) begin
      model_reset();
      tr_state       = TrIdle;
      exp_pready     = 1'b0;
      exp_rd_req     = 1'b0;
      exp_sw_trigger = 1'b0;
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
      check("min_clear_o", 64'(min_clear), 64'(exp_min_clear));
      if (rd_req) check("rd_line_o", 64'(rd_line), 64'(m_read_line));
      // pd_ctrl_t holds capture in its top bit and axi_mode in bit 0
      check("ctrl_o", 64'(ctrl), 64'({
            m_ctrl[0], m_ctrl[1], m_ctrl[2], m_ctrl[3], m_ctrl[4], m_ctrl[5]}));
      check("pretrig_depth_o", 64'(pretrig_depth), 64'(m_pretrig));
      check("rule_enable_o", rule_enable, 64'(m_rule_enable));
      check("margin_mask_o", margin_mask, 64'(m_margin_mask));
      for (int n = 0; n < NumTimingRegs; n++) begin
        if (timing[n] !== m_timing[n])
          check($sformatf("timing_o[%0d]", n), 64'(timing[n]), 64'(m_timing[n]));
      end
      if (irq) cov_irq_high++;
      if (sw_trigger) cov_sw_trigger++;
      if (min_clear != 0) cov_min_clear++;

      foreach (clear_skid[n]) clear_skid[n] = 1'b0;
      foreach (clear_trace[n]) clear_trace[n] = 1'b0;
      foreach (clear_viol[n]) clear_viol[n] = 1'b0;
      clear_side      = 1'b0;
      clear_skipped   = 1'b0;
      irq_clear       = '0;
      next_pready     = 1'b0;
      next_rd_req     = 1'b0;
      next_sw_trigger = 1'b0;
      next_min_clear  = '0;

      // a unit write strobe only in the completing clock of a write to its window
      begin
        target_t current;
        bit expected_strobe;
        current = decode(tr_addr);
        expected_strobe = tr_state == TrRespond && tr_write && current.kind == KUnit;
        for (int unit = 0; unit < NumUnitWindows; unit++) begin
          check($sformatf("unit %0d write strobe", unit), 64'(unit_req[unit].write),
                64'(expected_strobe && current.index == unit));
          if (unit_req[unit].write) begin
            check("unit write address", 64'(unit_req[unit].addr), 64'(current.word));
            check("unit write data", 64'(unit_req[unit].wdata), 64'(req.pwdata));
            cov_unit_writes++;
          end
        end
      end

      // transfer steps
      case (tr_state)
        TrIdle: begin
          if (req.psel) begin
            tr_addr  = req.paddr;
            tr_write = req.pwrite;
            target   = decode(req.paddr);
            if (req.pwrite && req.paddr[1:0] == 2'b00 && req.paddr >= UnitRegBase &&
                req.paddr < UnitRegBase + 4 * UnitRegWords * NumUnitWindows) begin
              tr_state = TrSample;
            end else if (req.pwrite) begin
              tr_state    = TrRespond;
              next_pready = 1'b1;
              if (target.kind == KSwTrigger && req.pwdata[0] && m_ctrl[0] && capturing)
                next_sw_trigger = 1'b1;
              if (target.kind == KMinMargin && target.word == 0 && Cfg.HasChecker)
                next_min_clear[target.index] = 1'b1;
            end else if (target.kind == KLineData && target.index == 0) begin
              tr_state    = TrLineWait;
              next_rd_req = 1'b1;
            end else begin
              tr_state = TrSample;
            end
          end
        end
        TrLineWait: begin
          if (rd_ack) begin
            tr_state = TrSample;
          end else begin
            next_rd_req = 1'b1;
          end
        end
        TrSample: begin
          tr_expected = model_read(tr_addr);
          tr_state    = TrRespond;
          next_pready = 1'b1;
        end
        TrRespond: begin
          target = decode(tr_addr);
          check($sformatf("pslverr of %s %h", tr_write ? "write" : "read", tr_addr),
                64'(rsp.pslverr), 64'(target.kind == KHole));
          if (target.kind == KHole) cov_hole_errors++;
          if (tr_write) begin
            apply_write(tr_addr, req.pwdata);
          end else begin
            check($sformatf("read of %h", tr_addr), 64'(rsp.prdata), 64'(tr_expected));
            if (target.kind == KLineData && target.index == 15) begin
              if (m_read_line == NumLines - 1) cov_line_wrap++;
              m_read_line = (m_read_line + 1) % NumLines;
            end
          end
          tr_state = TrIdle;
        end
        default: tr_state = TrIdle;
      endcase

      // counters take the increments of the clock before, and a clearing write
      // keeps them
      for (int s = 0; s < Cfg.NumSubch; s++) begin
        if (clear_skid[s] && p_skid[s] != 0) cov_counter_meet++;
        if (clear_trace[s] && p_trace[s] != 0) cov_counter_meet++;
        m_skid[s]  = saturate((clear_skid[s] ? 0 : m_skid[s]) + p_skid[s]);
        m_trace[s] = saturate((clear_trace[s] ? 0 : m_trace[s]) + p_trace[s]);
        if (m_skid[s] == CounterMax || m_trace[s] == CounterMax) cov_saturated++;
        p_skid[s]  = skid_drop_inc[s];
        p_trace[s] = trace_drop_inc[s];
      end
      if (clear_side && p_side != 0) cov_counter_meet++;
      m_side = saturate((clear_side ? 0 : m_side) + p_side);
      p_side = side_drop_inc;
      if (Cfg.HasChecker) begin
        if (clear_skipped && p_skipped != 0) cov_counter_meet++;
        m_skipped = saturate((clear_skipped ? 0 : m_skipped) + p_skipped);
        p_skipped = skipped_inc;
        for (int rule = 0; rule < NumRules; rule++) begin
          if (clear_viol[rule] && p_viol[rule] != 0) cov_counter_meet++;
          m_viol[rule] = saturate((clear_viol[rule] ? 0 : m_viol[rule]) + p_viol[rule]);
          p_viol[rule] = viol_inc[rule];
        end
      end

      // interrupts, the event wins over a clearing write; the violation bit
      // follows the violation counters
      irq_event  = NumIrqs'({ring_threshold, drain_error, window_event, p_viol_any, gap_event,
                             done_event, trigger_event});
      p_viol_any = Cfg.HasChecker && viol_inc != 0;
      if ((irq_clear & irq_event) != 0) cov_irq_meet++;
      m_irq_status   = (m_irq_status & ~irq_clear) | irq_event;
      exp_irq        = |(m_irq_status & m_irq_enable);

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
      copy_busy <= 1'b0;
    end else if (rd_ack) begin
      // the holding register takes the line at the end of the acknowledge clock
      rd_ack    <= 1'b0;
      copy_busy <= 1'b0;
      for (int word = 0; word < 16; word++) rd_data[32*word+:32] <= $urandom;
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
        offset                                        = {$urandom, $urandom};
      end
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
      PreSkid:    m_skid[index] = value;
      PreTrace:   m_trace[index] = value;
      PreSide:    m_side = value;
      PreSkipped: m_skipped = value;
      PreViol:    m_viol[index] = value;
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
    min_margin                                                                       = '0;
    tr_state                                                                         = TrIdle;
    exp_pready                                                                       = 1'b0;
    exp_rd_req                                                                       = 1'b0;
    exp_irq                                                                          = 1'b0;
    exp_sw_trigger                                                                   = 1'b0;
    exp_min_clear                                                                    = '0;
    {cov_counter_meet, cov_irq_meet, cov_saturated, cov_line_waits, cov_line_wrap}   = '0;
    {cov_hole_errors, cov_first_cycle_access, cov_reset_in_transfer, cov_sw_trigger} = '0;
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
