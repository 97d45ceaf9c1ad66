package pd_tb_pkg;

  // register map
  localparam logic [15:0] RegId            = 16'h0000;
  localparam logic [15:0] RegFeature0      = 16'h0004;
  localparam logic [15:0] RegFeature1      = 16'h0008;
  localparam logic [15:0] RegCtrl          = 16'h0010;
  localparam logic [15:0] RegStatus        = 16'h0014;
  localparam logic [15:0] RegIrqStatus     = 16'h0018;
  localparam logic [15:0] RegIrqEnable     = 16'h001C;
  localparam logic [15:0] RegSwTrigger     = 16'h0020;
  localparam logic [15:0] RegPretrigDepth  = 16'h0024;
  localparam logic [15:0] RegWriteLine     = 16'h0030;
  localparam logic [15:0] RegOldestLine    = 16'h0034;
  localparam logic [15:0] RegTrigLine      = 16'h0038;
  localparam logic [15:0] RegTrigCount     = 16'h003C;
  localparam logic [15:0] RegReadLine      = 16'h0040;
  localparam logic [15:0] RegRecords       = 16'h0044;
  localparam logic [15:0] RegBlockSeq      = 16'h0048;
  localparam logic [15:0] RegTimeOffsetLo  = 16'h0050;
  localparam logic [15:0] RegTimeOffsetHi  = 16'h0054;
  localparam logic [15:0] RegLineData0     = 16'h0080;
  localparam logic [15:0] RegSkidDrops0    = 16'h0100;
  localparam logic [15:0] RegTraceDrops0   = 16'h0120;
  localparam logic [15:0] RegSideDrops     = 16'h0140;
  localparam logic [15:0] RegTiming0       = 16'h0200;
  localparam logic [15:0] RegRuleEnableLo  = 16'h0300;
  localparam logic [15:0] RegRuleEnableHi  = 16'h0304;
  localparam logic [15:0] RegMarginMaskLo  = 16'h0308;
  localparam logic [15:0] RegMarginMaskHi  = 16'h030C;
  localparam logic [15:0] RegSkippedChecks = 16'h0310;
  localparam logic [15:0] RegViolCount0    = 16'h0400;
  localparam logic [15:0] RegMinMargin0    = 16'h0600;

  localparam logic [31:0] IdValue = 32'h5044_0001;

  // CTRL fields
  localparam int unsigned CtrlCapture = 0;
  localparam int unsigned CtrlCodec   = 1;
  localparam int unsigned CtrlChecker = 2;
  localparam int unsigned CtrlStats   = 3;
  localparam int unsigned CtrlMode    = 4;
  localparam int unsigned CtrlAxiMode = 5;

  // STATUS fields
  localparam int unsigned StatusCapturing = 0;
  localparam int unsigned StatusTriggered = 1;
  localparam int unsigned StatusDone      = 2;
  localparam int unsigned StatusWrapped   = 3;
  localparam int unsigned StatusFrozen    = 4;

  // IRQ_STATUS fields
  localparam int unsigned IrqTrigger   = 0;
  localparam int unsigned IrqDone      = 1;
  localparam int unsigned IrqGap       = 2;
  localparam int unsigned IrqViolation = 3;

  // decoder record kinds and counters, as in the C model
  localparam int KindSync      = 'h11;
  localparam int KindGap       = 'h12;
  localparam int KindTimeLoad  = 'h13;
  localparam int KindViolation = 'h14;
  localparam int KindTrigger   = 'h15;
  localparam int KindCommand   = 'h100;

  localparam int CountLines       = 0;
  localparam int CountBlocks      = 1;
  localparam int CountRecords     = 2;
  localparam int CountCommands    = 3;
  localparam int CountGaps        = 4;
  localparam int CountGapLost     = 5;
  localparam int CountTimeLoads   = 6;
  localparam int CountViolations  = 7;
  localparam int CountTriggers    = 8;
  localparam int CountPadBytes    = 9;
  localparam int CountErrors      = 10;
  localparam int CountWarnings    = 11;
  localparam int CountSeq         = 12;
  localparam int CountMatched     = 13;
  localparam int CountMissing     = 14;
  localparam int CountSkidLost0   = 15;
  localparam int CountTraceLost0  = 23;
  localparam int CountSideLost    = 31;
  localparam int CountFirstSeq    = 32;
  localparam int CountFirstCount  = 33;

  // decoder and scoreboard
  import "DPI-C" function chandle pd_dpi_sb_new(input int num_subch, input int ts_width);
  import "DPI-C" function void pd_dpi_sb_reset(input chandle sb);
  import "DPI-C" function void pd_dpi_sb_cmd(input chandle sb, input int subch, input int cmd, input int ap,
                                             input int rank, input int bg, input int bank, input int addr,
                                             input longint unsigned itime, input longint unsigned ts,
                                             input int optional);
  import "DPI-C" function void pd_dpi_sb_load(input chandle sb, input longint unsigned itime,
                                              input longint unsigned new_ts, input longint unsigned old_ts,
                                              input int optional);
  import "DPI-C" function void pd_dpi_sb_trigger(input chandle sb, input longint unsigned itime,
                                                 input longint unsigned ts, input int optional);
  import "DPI-C" function chandle pd_dpi_dec_new(input chandle sb, input int num_subch, input int ts_width,
                                                 input string name);
  import "DPI-C" function void pd_dpi_dec_begin(input chandle dec, input int at_capture_start,
                                                input int offset_known, input longint unsigned offset);
  import "DPI-C" function void pd_dpi_dec_reference(input chandle dec, input longint unsigned ts);
  import "DPI-C" function void pd_dpi_dec_verbose(input chandle dec, input int verbose);
  import "DPI-C" function int pd_dpi_dec_line(input chandle dec, input bit [511:0] line);
  import "DPI-C" function int pd_dpi_dec_tail(input chandle dec, input bit [511:0] line);
  import "DPI-C" function int pd_dpi_dec_finish(input chandle dec, input int head_open, input int tail_open);
  import "DPI-C" function int pd_dpi_dec_pop(input chandle dec, output int kind, output int subch,
                                             output longint unsigned index, output longint unsigned line,
                                             output longint unsigned ts, output longint unsigned field_a,
                                             output longint unsigned field_b, output longint unsigned field_c);
  import "DPI-C" function longint unsigned pd_dpi_dec_count(input chandle dec, input int which);
  import "DPI-C" function int pd_dpi_dec_errors(input chandle dec);
  import "DPI-C" function void pd_dpi_dec_report(input chandle dec);
  import "DPI-C" function longint pd_dpi_dec_block_of(input chandle dec, input longint unsigned index);
  import "DPI-C" function longint pd_dpi_dec_block_count(input chandle dec, input longint unsigned seq);

  // commands
  localparam int CmdAct   = 1;
  localparam int CmdRd    = 2;
  localparam int CmdWr    = 3;
  localparam int CmdPreAb = 4;
  localparam int CmdPreSb = 5;
  localparam int CmdPrePb = 6;
  localparam int CmdRefAb = 7;
  localparam int CmdRefSb = 8;
  localparam int CmdRfmAb = 9;
  localparam int CmdRfmSb = 10;
  localparam int CmdMrw   = 11;
  localparam int CmdMrr   = 12;
  localparam int CmdSre   = 13;
  localparam int CmdSrx   = 14;
  localparam int CmdPde   = 15;
  localparam int CmdPdx   = 16;

  function automatic bit two_ck(int cmd);
    return cmd inside {CmdAct, CmdRd, CmdWr, CmdMrw, CmdMrr};
  endfunction

  function automatic int random_two_ck();
    int pick = $urandom_range(9);
    if (pick < 3) return CmdAct;
    if (pick < 6) return CmdRd;
    if (pick < 8) return CmdWr;
    if (pick < 9) return CmdMrw;
    return CmdMrr;
  endfunction

  function automatic int random_one_ck();
    int pick = $urandom_range(15);
    if (pick < 5) return CmdPrePb;
    case (pick)
      5: return CmdPreSb;
      6: return CmdPreAb;
      7: return CmdRefAb;
      8: return CmdRefSb;
      9: return CmdRfmAb;
      10: return CmdRfmSb;
      11: return CmdSre;
      12: return CmdSrx;
      13: return CmdPde;
      14: return CmdPdx;
      default: return CmdPrePb;
    endcase
  endfunction

  // codes outside the command table: 0 and 17 to 31
  function automatic int outside_code();
    int pick = $urandom_range(15);
    return (pick == 0) ? 0 : 16 + pick;
  endfunction

endpackage
