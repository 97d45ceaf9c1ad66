module pd_regs #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg,
  parameter type apb_req_t = pd_pkg::pd_apb_req_t,
  parameter type apb_rsp_t = pd_pkg::pd_apb_rsp_t
) (
  input  logic                                           clk_i,
  // disable iff in the assertions reads as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input  logic                                           rst_ni,
  // verilator lint_on SYNCASYNCNET
  // PPROT and PSTRB are ignored: every write is a whole word
  // verilator lint_off UNUSEDSIGNAL
  input  apb_req_t                                       apb_req_i,
  // verilator lint_on UNUSEDSIGNAL
  output apb_rsp_t                                       apb_rsp_o,
  output pd_pkg::pd_ctrl_t                               ctrl_o,
  output pd_pkg::pd_timing_t                             timing_o,
  output logic               [                63:0]      rule_enable_o,
  output logic               [                63:0]      margin_mask_o,
  output logic               [                23:0]      pretrig_depth_o,
  output logic                                           sw_trigger_o,
  output logic                                           rd_req_o,
  output logic               [                19:0]      rd_line_o,
  input  logic                                           rd_ack_i,
  input  logic               [               511:0]      rd_data_i,
  input  logic                                           capturing_i,
  input  logic                                           triggered_i,
  input  logic                                           done_i,
  input  logic                                           wrapped_i,
  input  logic                                           frozen_i,
  input  logic               [                19:0]      write_line_i,
  input  logic               [                19:0]      oldest_line_i,
  input  logic               [                19:0]      trig_line_i,
  input  logic               [                31:0]      trig_count_i,
  input  logic               [                31:0]      records_i,
  input  logic               [                31:0]      block_seq_i,
  input  logic                                           trigger_event_i,
  input  logic                                           done_event_i,
  input  pd_pkg::pd_itime_t                              stamp_itime_i,
  input  pd_pkg::pd_ts_t                                 stamp_ts_i,
  input  logic               [    Cfg.NumSubch-1:0][3:0] skid_drop_inc_i,
  input  logic               [    Cfg.NumSubch-1:0][7:0] trace_drop_inc_i,
  input  logic               [                 7:0]      side_drop_inc_i,
  input  logic                                           gap_event_i,
  input  logic               [pd_pkg::NumRules-1:0][7:0] viol_inc_i,
  input  logic               [                15:0]      skipped_inc_i,
  input  pd_pkg::pd_margin_t [pd_pkg::NumRules-1:0]      min_margin_i,
  output logic               [pd_pkg::NumRules-1:0]      min_clear_o,
  output pd_pkg::pd_ureg_req_t [pd_pkg::NumUnitWindows-1:0] unit_req_o,
  input  pd_pkg::pd_ureg_rsp_t [pd_pkg::NumUnitWindows-1:0] unit_rsp_i,
  input  logic                                           window_event_i,
  input  logic                                           drain_error_i,
  input  logic                                           ring_threshold_i,
  output logic                                           irq_o
);

  localparam int unsigned DataWidth = pd_pkg::ApbDataWidth;
  localparam int unsigned AddrWidth = pd_pkg::ApbAddrWidth;
  localparam int unsigned NumRules = pd_pkg::NumRules;
  localparam int unsigned NumTimingRegs = pd_pkg::NumTimingRegs;
  localparam int unsigned NumLines = Cfg.BufferKiB * 1024 / pd_pkg::LineBytes;
  localparam int unsigned LineIndexWidth = $clog2(NumLines);
  localparam int unsigned LineWords = pd_pkg::LineBits / DataWidth;
  localparam int unsigned MarginWords = 4;
  localparam int unsigned IndexWidth = 8;
  localparam int unsigned NumIrqs = 7;
  localparam int unsigned DepthWidth = 24;
  localparam int unsigned MaxSubch = pd_pkg::MaxSubch;
  localparam int unsigned MarginWidth = pd_pkg::SpacingWidth + 1;
  localparam pd_pkg::pd_ts_t TsMask = (Cfg.TsWidth >= pd_pkg::TsMaxWidth) ? '1
      : ((pd_pkg::pd_ts_t'(1) << Cfg.TsWidth) - 1);

  // register map
  localparam logic [AddrWidth-1:0] LineBase = 16'h0080;
  localparam logic [AddrWidth-1:0] DropsBase = 16'h0100;
  localparam logic [AddrWidth-1:0] TimingBase = 16'h0200;
  localparam logic [AddrWidth-1:0] RuleBase = 16'h0300;
  localparam logic [AddrWidth-1:0] ViolBase = 16'h0400;
  localparam logic [AddrWidth-1:0] MarginBase = 16'h0600;

  localparam int unsigned MiscWordCount = 32;
  localparam int unsigned DropsWordCount = 2 * MaxSubch + 1;
  localparam int unsigned RuleWordCount = 5;

  localparam logic [DataWidth-1:0] IdValue = 32'h5044_0001;

  typedef enum logic [4:0] {
    WordId           = 5'd0,
    WordFeature0     = 5'd1,
    WordFeature1     = 5'd2,
    WordCtrl         = 5'd4,
    WordStatus       = 5'd5,
    WordIrqStatus    = 5'd6,
    WordIrqEnable    = 5'd7,
    WordSwTrigger    = 5'd8,
    WordPretrigDepth = 5'd9,
    WordWriteLine    = 5'd12,
    WordOldestLine   = 5'd13,
    WordTrigLine     = 5'd14,
    WordTrigCount    = 5'd15,
    WordReadLine     = 5'd16,
    WordRecords      = 5'd17,
    WordBlockSeq     = 5'd18,
    WordOffsetLo     = 5'd20,
    WordOffsetHi     = 5'd21
  } misc_word_e;

  localparam logic [MiscWordCount-1:0] MiscWordsPresent =
      (32'd1 << WordId) | (32'd1 << WordFeature0) | (32'd1 << WordFeature1) |
      (32'd1 << WordCtrl) | (32'd1 << WordStatus) | (32'd1 << WordIrqStatus) |
      (32'd1 << WordIrqEnable) | (32'd1 << WordSwTrigger) | (32'd1 << WordPretrigDepth) |
      (32'd1 << WordWriteLine) | (32'd1 << WordOldestLine) | (32'd1 << WordTrigLine) |
      (32'd1 << WordTrigCount) | (32'd1 << WordReadLine) | (32'd1 << WordRecords) |
      (32'd1 << WordBlockSeq) | (32'd1 << WordOffsetLo) | (32'd1 << WordOffsetHi);

  typedef enum logic [2:0] {
    WordRuleEnableLo  = 3'd0,
    WordRuleEnableHi  = 3'd1,
    WordMarginMaskLo  = 3'd2,
    WordMarginMaskHi  = 3'd3,
    WordSkippedChecks = 3'd4
  } rule_word_e;

  localparam int unsigned SideDropsWord = 2 * MaxSubch;

  // CTRL bits
  localparam int unsigned CtrlBits = 6;
  localparam int unsigned CtrlCapture = 0;
  localparam int unsigned CtrlCodec = 1;
  localparam int unsigned CtrlChecker = 2;
  localparam int unsigned CtrlStats = 3;
  localparam int unsigned CtrlMode = 4;
  localparam int unsigned CtrlAxiMode = 5;

  typedef enum logic [3:0] {
    RegionNone,
    RegionMisc,
    RegionLine,
    RegionDrops,
    RegionTiming,
    RegionRule,
    RegionViol,
    RegionMargin,
    RegionUnit
  } region_e;

  typedef enum logic [1:0] {
    StIdle,
    StRead,
    StLineWait,
    StRespond
  } state_e;

  // build parameters seen by software
  localparam logic [1:0] AxiWidthCode = (Cfg.AxiDataWidth == 512) ? 2'd2 :
                                        (Cfg.AxiDataWidth == 256) ? 2'd1 : 2'd0;

  localparam logic [DataWidth-1:0] Feature0Value = {
    Cfg.HasAxiDrain,
    Cfg.HasStats,
    Cfg.HasChecker,
    Cfg.HasCodec,
    5'(Cfg.TrigComparators - 1),
    4'(Cfg.TrigStates - 1),
    7'(Cfg.TsWidth),
    Cfg.NumBanksPerGroup == 4,
    3'(Cfg.NumBankGroups - 1),
    4'(Cfg.NumRanks - 1),
    4'(Cfg.NumSubch - 1)
  };

  localparam logic [DataWidth-1:0] Feature1Value = {
    4'd0, 4'(pd_pkg::NumLanes), AxiWidthCode, 11'(Cfg.BufferKiB), 4'(Cfg.VictimDepth), 7'(Cfg.TopK)
  };

  localparam logic [NumIrqs-1:0] IrqBitTrigger = 7'd1 << 0;
  localparam logic [NumIrqs-1:0] IrqBitDone = 7'd1 << 1;
  localparam logic [NumIrqs-1:0] IrqBitGap = 7'd1 << 2;
  localparam logic [NumIrqs-1:0] IrqBitViolation = 7'd1 << 3;
  localparam logic [NumIrqs-1:0] IrqBitWindow = 7'd1 << 4;
  localparam logic [NumIrqs-1:0] IrqBitDrainError = 7'd1 << 5;
  localparam logic [NumIrqs-1:0] IrqBitRingThreshold = 7'd1 << 6;

  localparam int unsigned UnitAddrWidth = pd_pkg::UnitAddrWidth;

  // address decode
  localparam int unsigned WordAddrWidth = AddrWidth - 2;

  localparam logic [WordAddrWidth-1:0] LineWordBase = LineBase[AddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] DropsWordBase = DropsBase[AddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] TimingWordBase = TimingBase[AddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] RuleWordBase = RuleBase[AddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] ViolWordBase = ViolBase[AddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] MarginWordBase = MarginBase[AddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] UnitWordBase = WordAddrWidth'(pd_pkg::UnitRegBase / 4);

  logic    [    AddrWidth-1:0] paddr;
  logic    [WordAddrWidth-1:0] word_addr;
  region_e                     decode_region;
  logic    [   IndexWidth-1:0] decode_index;
  logic    [UnitAddrWidth-1:0] decode_unit_addr;

  assign paddr     = apb_req_i.paddr;
  assign word_addr = paddr[AddrWidth-1:2];

  always_comb begin
    decode_region = RegionNone;
    decode_index  = IndexWidth'(word_addr);

    if (paddr[1:0] != 2'b00) begin
      decode_region = RegionNone;
    end else if (word_addr < WordAddrWidth'(MiscWordCount)) begin
      if (MiscWordsPresent[word_addr[4:0]]) begin
        decode_region = RegionMisc;
      end
    end else if (word_addr >= LineWordBase &&
                 word_addr < LineWordBase + WordAddrWidth'(LineWords)) begin
      decode_region = RegionLine;
      decode_index  = IndexWidth'(word_addr - LineWordBase);
    end else if (word_addr >= DropsWordBase &&
                 word_addr < DropsWordBase + WordAddrWidth'(DropsWordCount)) begin
      decode_region = RegionDrops;
      decode_index  = IndexWidth'(word_addr - DropsWordBase);
    end else if (word_addr >= TimingWordBase &&
                 word_addr < TimingWordBase + WordAddrWidth'(NumTimingRegs)) begin
      decode_region = RegionTiming;
      decode_index  = IndexWidth'(word_addr - TimingWordBase);
    end else if (word_addr >= RuleWordBase &&
                 word_addr < RuleWordBase + WordAddrWidth'(RuleWordCount)) begin
      decode_region = RegionRule;
      decode_index  = IndexWidth'(word_addr - RuleWordBase);
    end else if (word_addr >= ViolWordBase &&
                 word_addr < ViolWordBase + WordAddrWidth'(NumRules)) begin
      decode_region = RegionViol;
      decode_index  = IndexWidth'(word_addr - ViolWordBase);
    end else if (word_addr >= MarginWordBase &&
                 word_addr < MarginWordBase + WordAddrWidth'(MarginWords * NumRules)) begin
      decode_region = RegionMargin;
      decode_index  = IndexWidth'(word_addr - MarginWordBase);
    end else if (word_addr >= UnitWordBase &&
                 word_addr < UnitWordBase + WordAddrWidth'(pd_pkg::UnitRegWords * pd_pkg::NumUnitWindows)) begin
      decode_region = RegionUnit;
      decode_index  = IndexWidth'((word_addr - UnitWordBase) >> UnitAddrWidth);
    end
  end

  assign decode_unit_addr = UnitAddrWidth'(word_addr - UnitWordBase);

  // transfer control
  state_e                   state_q;
  state_e                   state_d;
  region_e                  region_q;
  logic    [IndexWidth-1:0] index_q;
  logic                     write_q;
  logic    [ DataWidth-1:0] wdata_q;
  logic                     capture;
  logic                     decode_line_first;
  logic                     decode_misc;
  logic                     pready_q;
  logic                     pslverr_q;
  logic    [ DataWidth-1:0] prdata_q;
  logic    [ DataWidth-1:0] read_word;
  logic    [ DataWidth-1:0] offset_word;
  logic                     offset_low_read_q;
  logic                     offset_high_read_q;
  logic                     rd_req_q;
  region_e                  region_d;
  logic                     unit_error;
  logic [    DataWidth-1:0] unit_word;

  assign decode_line_first = (decode_region == RegionLine) && (decode_index[3:0] == 4'd0);
  assign decode_misc       = decode_region == RegionMisc;

  // A transfer is taken in the first clock that PSEL is seen in idle. That is
  // the setup phase, except after reset, when the setup phase may have been
  // driven while the block was still in reset. A read holds PREADY low for one
  // clock, so that the read mux ends at a flop rather than at the port. So
  // does every access to a unit window, whose response register loads in the
  // first access clock.
  always_comb begin
    state_d = state_q;
    capture = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (apb_req_i.psel) begin
          capture = 1'b1;
          if (apb_req_i.pwrite && decode_region != RegionUnit) begin
            state_d = StRespond;
          end else if (decode_line_first) begin
            state_d = StLineWait;
          end else begin
            state_d = StRead;
          end
        end
      end
      StLineWait: begin
        if (rd_ack_i) begin
          state_d = StRead;
        end
      end
      StRead: begin
        state_d = StRespond;
      end
      StRespond: begin
        state_d = StIdle;
      end
    endcase
  end

  assign region_d = capture ? decode_region : region_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      region_q  <= RegionNone;
      index_q   <= '0;
      write_q   <= 1'b0;
      wdata_q   <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
      rd_req_q  <= 1'b0;
      offset_low_read_q  <= 1'b0;
      offset_high_read_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (capture) begin
        region_q <= decode_region;
        index_q  <= decode_index;
        write_q  <= apb_req_i.pwrite;
        wdata_q  <= apb_req_i.pwdata;
        offset_low_read_q  <= decode_misc && decode_index == IndexWidth'(WordOffsetLo);
        offset_high_read_q <= decode_misc && decode_index == IndexWidth'(WordOffsetHi);
      end
      pready_q  <= state_d == StRespond;
      pslverr_q <= (state_d == StRespond) && (region_d == RegionNone);
      prdata_q  <= (state_q == StRead) ? (read_word | offset_word) : '0;
      rd_req_q  <= state_d == StLineWait;
    end
  end

  // writes land at the end of the completing access clock
  logic                      write_commit;
  logic                      read_commit;
  logic                      misc_commit;
  logic                      ctrl_write;
  logic                      irq_status_write;
  logic                      irq_enable_write;
  logic                      pretrig_depth_write;
  logic                      read_line_write;
  logic [DropsWordCount-1:0] drops_write;
  logic [ NumTimingRegs-1:0] timing_write;
  logic [ RuleWordCount-1:0] rule_write;
  logic [      NumRules-1:0] viol_write;

  assign write_commit        = (state_q == StRespond) && write_q;
  assign read_commit         = (state_q == StRespond) && !write_q;

  assign misc_commit         = write_commit && (region_q == RegionMisc);
  assign ctrl_write          = misc_commit && (index_q == IndexWidth'(WordCtrl));
  assign irq_status_write    = misc_commit && (index_q == IndexWidth'(WordIrqStatus));
  assign irq_enable_write    = misc_commit && (index_q == IndexWidth'(WordIrqEnable));
  assign pretrig_depth_write = misc_commit && (index_q == IndexWidth'(WordPretrigDepth));
  assign read_line_write     = misc_commit && (index_q == IndexWidth'(WordReadLine));

  always_comb begin
    drops_write  = '0;
    timing_write = '0;
    rule_write   = '0;
    viol_write   = '0;
    for (int unsigned n = 0; n < DropsWordCount; n++) begin
      drops_write[n] = write_commit && (region_q == RegionDrops) && (index_q == IndexWidth'(n));
    end
    for (int unsigned n = 0; n < NumTimingRegs; n++) begin
      timing_write[n] = write_commit && (region_q == RegionTiming) && (index_q == IndexWidth'(n));
    end
    for (int unsigned n = 0; n < RuleWordCount; n++) begin
      rule_write[n] = write_commit && (region_q == RegionRule) && (index_q == IndexWidth'(n));
    end
    for (int unsigned n = 0; n < NumRules; n++) begin
      viol_write[n] = write_commit && (region_q == RegionViol) && (index_q == IndexWidth'(n));
    end
  end

  // control and status
  logic [      CtrlBits-1:0] ctrl_q;
  logic [       NumIrqs-1:0] irq_status_q;
  logic [       NumIrqs-1:0] irq_status_d;
  logic [       NumIrqs-1:0] irq_enable_q;
  logic [       NumIrqs-1:0] irq_enable_d;
  logic [       NumIrqs-1:0] irq_event;
  logic [       NumIrqs-1:0] irq_clear;
  logic                      irq_q;
  logic [    DepthWidth-1:0] pretrig_depth_q;
  logic [LineIndexWidth-1:0] read_line_q;
  logic                      sw_trigger_q;
  logic                      line_advance;
  logic                      viol_counted_q;

  assign irq_event = (trigger_event_i ? IrqBitTrigger : '0) |
                     (done_event_i ? IrqBitDone : '0) |
                     (gap_event_i ? IrqBitGap : '0) |
                     (viol_counted_q ? IrqBitViolation : '0) |
                     (window_event_i ? IrqBitWindow : '0) |
                     (drain_error_i ? IrqBitDrainError : '0) |
                     (ring_threshold_i ? IrqBitRingThreshold : '0);

  assign irq_clear = irq_status_write ? wdata_q[NumIrqs-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = irq_enable_write ? wdata_q[NumIrqs-1:0] : irq_enable_q;

  assign line_advance = read_commit && (region_q == RegionLine) &&
                        (index_q[3:0] == 4'(LineWords - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q          <= '0;
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      irq_q           <= 1'b0;
      pretrig_depth_q <= '0;
      read_line_q     <= '0;
      sw_trigger_q    <= 1'b0;
      viol_counted_q  <= 1'b0;
    end else begin
      // in step with the registered increments of the counter bank
      viol_counted_q <= Cfg.HasChecker && (|viol_inc_i);

      if (ctrl_write) begin
        ctrl_q[CtrlCapture] <= wdata_q[CtrlCapture];
        ctrl_q[CtrlChecker] <= wdata_q[CtrlChecker] && Cfg.HasChecker;
        ctrl_q[CtrlStats]   <= wdata_q[CtrlStats] && Cfg.HasStats;
        ctrl_q[CtrlMode]    <= wdata_q[CtrlMode];
        ctrl_q[CtrlAxiMode] <= wdata_q[CtrlAxiMode] && Cfg.HasAxiDrain;
        if (!ctrl_q[CtrlCapture]) begin
          ctrl_q[CtrlCodec] <= wdata_q[CtrlCodec] && Cfg.HasCodec;
        end
      end

      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);

      if (pretrig_depth_write) begin
        pretrig_depth_q <= wdata_q[DepthWidth-1:0];
      end

      if (read_line_write) begin
        read_line_q <= wdata_q[LineIndexWidth-1:0];
      end else if (line_advance) begin
        read_line_q <= read_line_q + LineIndexWidth'(1'b1);
      end

      // CTRL is judged in the setup clock, because no other transfer can
      // change it before the access clock that carries the pulse. The
      // capturing flag is left to the side queue, which reads it two clocks
      // after the pulse. Here it would still be low for a trigger in the
      // first access clock after the write that starts capture.
      sw_trigger_q <= capture && apb_req_i.pwrite && (decode_region == RegionMisc) &&
                      (decode_index[4:0] == WordSwTrigger) && apb_req_i.pwdata[0] &&
                      ctrl_q[CtrlCapture];
    end
  end

  // timing checker settings
  logic [NumTimingRegs-1:0][pd_pkg::TimingRegWidth-1:0] timing_q;
  logic [     NumRules-1:0]                             rule_enable_q;
  logic [     NumRules-1:0]                             margin_mask_q;
  logic [     NumRules-1:0]                             min_clear_q;

  if (Cfg.HasChecker) begin : gen_checker_regs
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timing_q      <= '0;
        rule_enable_q <= '1;
        margin_mask_q <= '1;
        min_clear_q   <= '0;
      end else begin
        for (int unsigned n = 0; n < NumTimingRegs; n++) begin
          if (timing_write[n]) begin
            timing_q[n] <= wdata_q[pd_pkg::TimingRegWidth-1:0];
          end
        end

        if (rule_write[WordRuleEnableLo]) begin
          rule_enable_q[31:0] <= wdata_q;
        end
        if (rule_write[WordRuleEnableHi]) begin
          rule_enable_q[NumRules-1:32] <= wdata_q[NumRules-33:0];
        end
        if (rule_write[WordMarginMaskLo]) begin
          margin_mask_q[31:0] <= wdata_q;
        end
        if (rule_write[WordMarginMaskHi]) begin
          margin_mask_q[NumRules-1:32] <= wdata_q[NumRules-33:0];
        end

        // word 0 of a rule's minimum, pulsed in the access clock
        for (int unsigned rule = 0; rule < NumRules; rule++) begin
          min_clear_q[rule] <= capture && apb_req_i.pwrite && (decode_region == RegionMargin) &&
                               (decode_index == IndexWidth'(MarginWords * rule));
        end
      end
    end
  end else begin : gen_no_checker_regs
    logic unused_checker_writes;

    assign unused_checker_writes = ^{timing_write, rule_write[WordMarginMaskHi:WordRuleEnableLo]};
    assign timing_q              = '0;
    assign rule_enable_q         = '0;
    assign margin_mask_q         = '0;
    assign min_clear_q           = '0;
  end

  // counters
  logic [Cfg.NumSubch-1:0]       skid_clear;
  logic [Cfg.NumSubch-1:0]       trace_clear;
  logic [    NumRules-1:0]       viol_clear;
  logic [Cfg.NumSubch-1:0][31:0] skid_drops;
  logic [Cfg.NumSubch-1:0][31:0] trace_drops;
  logic [            31:0]       side_drops;
  logic [            31:0]       skipped_checks;
  logic [    NumRules-1:0][31:0] viol_count;

  for (genvar subch = 0; subch < Cfg.NumSubch; subch++) begin : gen_drop_clear
    assign skid_clear[subch]  = drops_write[subch];
    assign trace_clear[subch] = drops_write[MaxSubch+subch];
  end

  assign viol_clear = viol_write;

  pd_counters #(
    .Cfg(Cfg)
  ) u_counters (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .skid_drop_inc_i (skid_drop_inc_i),
    .trace_drop_inc_i(trace_drop_inc_i),
    .side_drop_inc_i (side_drop_inc_i),
    .skipped_inc_i   (skipped_inc_i),
    .viol_inc_i      (viol_inc_i),
    .skid_clear_i    (skid_clear),
    .trace_clear_i   (trace_clear),
    .side_clear_i    (drops_write[SideDropsWord]),
    .skipped_clear_i (rule_write[WordSkippedChecks]),
    .viol_clear_i    (viol_clear),
    .skid_drops_o    (skid_drops),
    .trace_drops_o   (trace_drops),
    .side_drops_o    (side_drops),
    .skipped_checks_o(skipped_checks),
    .viol_count_o    (viol_count)
  );

  // read data
  logic               [DataWidth-1:0]                             misc_word;
  logic               [LineWords-1:0][             DataWidth-1:0] line_words;
  logic               [ MaxSubch-1:0][             DataWidth-1:0] skid_words;
  logic               [ MaxSubch-1:0][             DataWidth-1:0] trace_words;
  logic               [DataWidth-1:0]                             drops_word;
  logic               [         63:0][pd_pkg::TimingRegWidth-1:0] timing_words;
  logic               [DataWidth-1:0]                             rule_word;
  logic               [         63:0][             DataWidth-1:0] viol_words;
  pd_pkg::pd_margin_t [         63:0]                             margin_entries;
  // the rule field repeats the entry's own index
  // verilator lint_off UNUSEDSIGNAL
  pd_pkg::pd_margin_t                                             margin_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic               [DataWidth-1:0]                             margin_word;

  always_comb begin
    misc_word = '0;
    case (misc_word_e'(index_q[4:0]))
      WordId:           misc_word = IdValue;
      WordFeature0:     misc_word = Feature0Value;
      WordFeature1:     misc_word = Feature1Value;
      WordCtrl:         misc_word = DataWidth'(ctrl_q);
      WordStatus:       misc_word = {27'd0, frozen_i, wrapped_i, done_i, triggered_i, capturing_i};
      WordIrqStatus:    misc_word = DataWidth'(irq_status_q);
      WordIrqEnable:    misc_word = DataWidth'(irq_enable_q);
      WordSwTrigger:    misc_word = '0;
      WordPretrigDepth: misc_word = DataWidth'(pretrig_depth_q);
      WordWriteLine:    misc_word = DataWidth'(write_line_i);
      WordOldestLine:   misc_word = DataWidth'(oldest_line_i);
      WordTrigLine:     misc_word = DataWidth'(trig_line_i);
      WordTrigCount:    misc_word = trig_count_i;
      WordReadLine:     misc_word = DataWidth'(read_line_q);
      WordRecords:      misc_word = records_i;
      WordBlockSeq:     misc_word = block_seq_i;
      WordOffsetLo:     misc_word = '0;
      WordOffsetHi:     misc_word = '0;
      default:          misc_word = '0;
    endcase
  end

  // Time offset, decoded at setup and joined after the mux. It is taken from
  // the stamp registers rather than from a register of the offset, which
  // would change a clock later, so a read in the clock after a load returns
  // the new offset.
  pd_pkg::pd_ts_t offset;

  assign offset = (stamp_ts_i - pd_pkg::pd_ts_t'(stamp_itime_i)) & TsMask;

  always_comb begin
    offset_word = '0;
    if (offset_low_read_q) begin
      offset_word = offset[31:0];
    end
    if (offset_high_read_q) begin
      offset_word = offset[63:32];
    end
  end

  always_comb begin
    for (int unsigned word = 0; word < LineWords; word++) begin
      line_words[word] = rd_data_i[word*DataWidth+:DataWidth];
    end
  end

  always_comb begin
    skid_words  = '0;
    trace_words = '0;
    for (int unsigned subch = 0; subch < Cfg.NumSubch; subch++) begin
      skid_words[subch]  = skid_drops[subch];
      trace_words[subch] = trace_drops[subch];
    end
  end

  always_comb begin
    if (index_q[4]) begin
      drops_word = side_drops;
    end else if (index_q[3]) begin
      drops_word = trace_words[index_q[2:0]];
    end else begin
      drops_word = skid_words[index_q[2:0]];
    end
  end

  always_comb begin
    timing_words = '0;
    viol_words = '0;
    margin_entries = '0;
    for (int unsigned n = 0; n < NumTimingRegs; n++) begin
      timing_words[n] = timing_q[n];
    end
    for (int unsigned rule = 0; rule < NumRules; rule++) begin
      viol_words[rule]     = viol_count[rule];
      margin_entries[rule] = min_margin_i[rule];
    end
  end

  always_comb begin
    case (rule_word_e'(index_q[2:0]))
      WordRuleEnableLo:  rule_word = rule_enable_q[31:0];
      WordRuleEnableHi:  rule_word = DataWidth'(rule_enable_q[NumRules-1:32]);
      WordMarginMaskLo:  rule_word = margin_mask_q[31:0];
      WordMarginMaskHi:  rule_word = DataWidth'(margin_mask_q[NumRules-1:32]);
      WordSkippedChecks: rule_word = skipped_checks;
      default:           rule_word = '0;
    endcase
  end

  // an unchecked rule reads its reset minimum and a zero location
  assign margin_entry = margin_entries[index_q[7:2]];

  always_comb begin
    margin_word = '0;
    if (!margin_entry.valid) begin
      margin_word = (index_q[1:0] == 2'd0) ? 32'h7fff_ffff : '0;
    end else begin
      unique case (index_q[1:0])
        2'd0:
        margin_word = {
          {(DataWidth - MarginWidth) {margin_entry.margin[MarginWidth-1]}}, margin_entry.margin
        };
        2'd1:
        margin_word = DataWidth'({
          margin_entry.bank, margin_entry.bg, margin_entry.rank, margin_entry.subch
        });
        2'd2: margin_word = margin_entry.ts[31:0];
        2'd3: margin_word = margin_entry.ts[63:32];
      endcase
    end
  end

  // unit windows
  // Each unit has its own request registers, so that no one register drives
  // the decode of every unit. The unit answers from its own response register
  // in the completing clock, and that response reaches PRDATA and PSLVERR
  // through an AND-OR of selects held here. keep holds the copies apart,
  // which synthesis would otherwise join as equal registers.
  logic [pd_pkg::NumUnitWindows-1:0]                unit_answers;
  logic [pd_pkg::NumUnitWindows-1:0]                unit_misses;
  logic [pd_pkg::NumUnitWindows-1:0][DataWidth-1:0] unit_words;

  for (genvar unit = 0; unit < pd_pkg::NumUnitWindows; unit++) begin : gen_unit
    (* keep *) logic [UnitAddrWidth-1:0] unit_addr_q;
    (* keep *) logic [    DataWidth-1:0] unit_wdata_q;
    (* keep *) logic                     unit_select_q;
    (* keep *) logic                     unit_read_q;
    (* keep *) logic                     unit_write_q;
    logic                                unit_answer_q;
    logic                                unit_select;

    assign unit_select = (decode_region == RegionUnit) && (decode_index == IndexWidth'(unit));

    // The write strobe cannot wait for the unit's hit, which arrives in the
    // same clock, so a unit ignores writes to words that hold no register.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unit_addr_q   <= '0;
        unit_wdata_q  <= '0;
        unit_select_q <= 1'b0;
        unit_read_q   <= 1'b0;
        unit_write_q  <= 1'b0;
        unit_answer_q <= 1'b0;
      end else begin
        if (capture) begin
          unit_addr_q   <= decode_unit_addr;
          unit_wdata_q  <= apb_req_i.pwdata;
          unit_select_q <= unit_select;
        end

        // read in the first access clock, write in the completing one
        unit_read_q   <= capture && unit_select && !apb_req_i.pwrite;
        unit_write_q  <= (state_q == StRead) && write_q && unit_select_q;
        unit_answer_q <= (state_q == StRead) && unit_select_q;
      end
    end

    assign unit_req_o[unit].addr  = unit_addr_q;
    assign unit_req_o[unit].wdata = unit_wdata_q;
    assign unit_req_o[unit].read  = unit_read_q;
    assign unit_req_o[unit].write = unit_write_q;

    assign unit_answers[unit] = unit_answer_q;
    assign unit_misses[unit]  = unit_answer_q && !unit_rsp_i[unit].hit;
    assign unit_words[unit]   = unit_answer_q && unit_rsp_i[unit].hit ? unit_rsp_i[unit].rdata : '0;
  end

  always_comb begin
    unit_error = |unit_misses;
    unit_word  = '0;
    for (int unsigned unit = 0; unit < pd_pkg::NumUnitWindows; unit++) begin
      unit_word |= unit_words[unit];
    end
  end

  always_comb begin
    read_word = '0;
    case (region_q)
      RegionMisc:   read_word = misc_word;
      RegionLine:   read_word = line_words[index_q[3:0]];
      RegionDrops:  read_word = drops_word;
      RegionTiming: read_word = DataWidth'(timing_words[index_q[5:0]]);
      RegionRule:   read_word = rule_word;
      RegionViol:   read_word = viol_words[index_q[5:0]];
      RegionMargin: read_word = Cfg.HasChecker ? margin_word : '0;
      default:      read_word = '0;
    endcase
  end

  // outputs
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.pslverr = pslverr_q || unit_error;
    apb_rsp_o.prdata  = prdata_q | unit_word;
  end

  assign ctrl_o = '{
          capture: ctrl_q[CtrlCapture],
          codec: ctrl_q[CtrlCodec],
          check: ctrl_q[CtrlChecker],
          stats: ctrl_q[CtrlStats],
          mode: ctrl_q[CtrlMode],
          axi_mode: ctrl_q[CtrlAxiMode]
      };
  assign timing_o = timing_q;
  assign rule_enable_o = 64'(rule_enable_q);
  assign margin_mask_o = 64'(margin_mask_q);
  assign pretrig_depth_o = pretrig_depth_q;
  assign sw_trigger_o = sw_trigger_q;
  assign rd_req_o = rd_req_q;
  assign rd_line_o = 20'(read_line_q);
  assign min_clear_o = min_clear_q;
  assign irq_o = irq_q;

`ifndef SYNTHESIS
  logic [pd_pkg::NumUnitWindows-1:0] unit_writes;
  logic [pd_pkg::NumUnitWindows-1:0] unit_reads;

  always_comb begin
    for (int unsigned unit = 0; unit < pd_pkg::NumUnitWindows; unit++) begin
      unit_writes[unit] = unit_req_o[unit].write;
      unit_reads[unit]  = unit_req_o[unit].read;
    end
  end

  // verilog_format: off
  // APB4 requester rules
  a_access_follows_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable)
  else $error("setup phase not followed by an access phase");

  a_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.penable |-> apb_req_i.psel)
  else $error("PENABLE without PSEL");

  a_stable_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=>
      $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite) &&
      (!apb_req_i.pwrite || $stable(apb_req_i.pwdata)))
  else $error("address or data changed between setup and access");

  a_stable_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
      apb_req_i.psel && apb_req_i.penable &&
      $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite) &&
      (!apb_req_i.pwrite || $stable(apb_req_i.pwdata)))
  else $error("access phase changed while PREADY was low");

  // APB4 completer rules
  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("PREADY outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pslverr |-> apb_rsp_o.pready)
  else $error("PSLVERR without PREADY");

  // line copy handshake
  a_ack_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_ack_i |-> rd_req_o)
  else $error("line copy acknowledged without a request");

  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_o && !rd_ack_i |=> rd_req_o && $stable(rd_line_o))
  else $error("line copy request dropped before its acknowledge");

  a_request_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_o && rd_ack_i |=> !rd_req_o)
  else $error("line copy request held after its acknowledge");

  // pulses and interrupt
  a_sw_trigger_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sw_trigger_o |-> apb_rsp_o.pready && write_q)
  else $error("software trigger outside a completing write");

  a_min_clear_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|min_clear_o) |-> apb_rsp_o.pready && write_q && $onehot(min_clear_o))
  else $error("minimum clear outside a completing write");

  a_irq_matches_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_o == (|(irq_status_q & irq_enable_q)))
  else $error("irq_o disagrees with IRQ_STATUS and IRQ_ENABLE");

  a_codec_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_q[CtrlCapture] |=> $stable(ctrl_q[CtrlCodec]))
  else $error("codec mode changed while capture was on");

  a_unit_write_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(unit_writes) && $onehot0(unit_reads))
  else $error("unit window access reaches more than one unit");

  a_unit_answer_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(unit_answers) && ((|unit_answers) == (pready_q && region_q == RegionUnit)))
  else $error("unit window response taken outside the completing clock of its access");

  a_unit_write_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|unit_writes) |-> (|(unit_writes & unit_answers)))
  else $error("unit window write without its response");

  // verilog_format: on
`endif

endmodule
