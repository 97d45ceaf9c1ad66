package pd_pkg;

  // build configuration
  typedef struct packed {
    int unsigned NumSubch;
    int unsigned NumRanks;
    int unsigned NumBankGroups;
    int unsigned NumBanksPerGroup;
    int unsigned TsWidth;
    int unsigned TrigStates;
    int unsigned TrigComparators;
    int unsigned TopK;
    int unsigned VictimDepth;
    int unsigned BufferKiB;
    int unsigned AxiDataWidth;
    int unsigned AxiAddrWidth;
    int unsigned AxiIdWidth;
    int unsigned SkidDepth;
    int unsigned TraceFifoDepth;
    int unsigned SideFifoDepth;
    bit          HasCodec;
    bit          HasChecker;
    bit          HasStats;
    bit          HasAxiDrain;
  } pd_cfg_t;

  localparam pd_cfg_t PdDefaultCfg = '{
    NumSubch:         2,
    NumRanks:         2,
    NumBankGroups:    8,
    NumBanksPerGroup: 4,
    TsWidth:          48,
    TrigStates:       16,
    TrigComparators:  32,
    TopK:             32,
    VictimDepth:      8,
    BufferKiB:        256,
    AxiDataWidth:     256,
    AxiAddrWidth:     48,
    AxiIdWidth:       4,
    SkidDepth:        32,
    TraceFifoDepth:   16,
    SideFifoDepth:    16,
    HasCodec:         1'b1,
    HasChecker:       1'b1,
    HasStats:         1'b1,
    HasAxiDrain:      1'b1
  };

  localparam pd_cfg_t PdMinCfg = '{
    NumSubch:         1,
    NumRanks:         1,
    NumBankGroups:    2,
    NumBanksPerGroup: 2,
    TsWidth:          48,
    TrigStates:       4,
    TrigComparators:  4,
    TopK:             4,
    VictimDepth:      2,
    BufferKiB:        64,
    AxiDataWidth:     128,
    AxiAddrWidth:     48,
    AxiIdWidth:       4,
    SkidDepth:        32,
    TraceFifoDepth:   16,
    SideFifoDepth:    16,
    HasCodec:         1'b0,
    HasChecker:       1'b0,
    HasStats:         1'b0,
    HasAxiDrain:      1'b0
  };

  localparam pd_cfg_t PdMaxCfg = '{
    NumSubch:         8,
    NumRanks:         16,
    NumBankGroups:    8,
    NumBanksPerGroup: 4,
    TsWidth:          64,
    TrigStates:       16,
    TrigComparators:  32,
    TopK:             64,
    VictimDepth:      8,
    BufferKiB:        1024,
    AxiDataWidth:     512,
    AxiAddrWidth:     48,
    AxiIdWidth:       4,
    SkidDepth:        32,
    TraceFifoDepth:   16,
    SideFifoDepth:    16,
    HasCodec:         1'b1,
    HasChecker:       1'b1,
    HasStats:         1'b1,
    HasAxiDrain:      1'b1
  };

  // fixed geometry
  localparam int unsigned PhasesPerClock = 8;
  localparam int unsigned NumLanes       = 5;
  localparam int unsigned MaxSubch       = 8;
  localparam int unsigned MaxRanks       = 16;
  localparam int unsigned MaxBankGroups  = 8;
  localparam int unsigned MaxBanks       = 4;
  localparam int unsigned RowWidth       = 18;
  localparam int unsigned ColWidth       = 11;
  localparam int unsigned AddrWidth      = 18;
  localparam int unsigned ITimeWidth     = 64;
  localparam int unsigned TsMaxWidth     = 64;
  localparam int unsigned RawTsWidth     = 48;
  localparam int unsigned LineBits       = 512;
  localparam int unsigned LineBytes      = LineBits / 8;
  localparam int unsigned BlockBytes     = 4096;
  localparam int unsigned LinesPerBlock  = BlockBytes / LineBytes;
  localparam int unsigned BufferBanks    = 16;
  localparam int unsigned TimingRegWidth = 16;
  localparam int unsigned SpacingWidth   = 24;
  localparam int unsigned ApbAddrWidth   = 16;
  localparam int unsigned ApbDataWidth   = 32;
  localparam int unsigned MaxRecBytes    = 32;
  localparam int unsigned CmdRecBytes    = 16;
  localparam int unsigned RawRecBytes    = 12;
  localparam int unsigned NumMergeOut    = 12;
  // records that a command source sends in one clock: a coded head holds a
  // gap, five commands and a written refresh run
  localparam int unsigned CmdSendMax     = NumLanes + 2;
  localparam int unsigned LinesPerClock  = 3;
  localparam int unsigned StopDrainClocks = 64;

  // Records per clock out of the merger and closed lines per clock out of
  // the packer. One subchannel issues at most five commands a clock, which
  // eight records a clock carry with room for its side records, and eight
  // raw records and a sync record fit two lines.
  function automatic int unsigned merge_out(int unsigned num_subch);
    return (num_subch > 1) ? NumMergeOut : 8;
  endfunction

  function automatic int unsigned lines_per_clock(int unsigned num_subch);
    return (num_subch > 1) ? LinesPerClock : 2;
  endfunction

  // Blocks of room kept for the records that can reach the buffer ahead of a
  // refresh run's record once capture starts ending: all that the trace
  // FIFOs, codecs, side queues and the merger's leaf queues hold (coded
  // commands of 13 bytes, violations of 32, triggers and time loads of 16),
  // and 22 clocks of the packer's output while the signal reaches the codecs
  // (3), the codec writes the run (3) and the record crosses to the buffer
  // (16).
  function automatic int unsigned ending_blocks(int unsigned num_subch, int unsigned trace_fifo_depth,
                                                int unsigned side_fifo_depth);
    int unsigned held;
    held = num_subch * ((trace_fifo_depth + 4) * (NumLanes + 1) * 13 + side_fifo_depth * 32) +
           2 * side_fifo_depth * 16 + num_subch * (2 * CmdSendMax * 13 + 4 * 32) + 2 * 32;
    return (held + 22 * LinesPerClock * LineBytes + 4 * LineBytes + BlockBytes - 1) / BlockBytes;
  endfunction

  typedef logic [ITimeWidth-1:0] pd_itime_t;
  typedef logic [TsMaxWidth-1:0] pd_ts_t;
  typedef logic [2:0]            pd_subch_t;
  typedef logic [3:0]            pd_rank_t;
  typedef logic [2:0]            pd_bg_t;
  typedef logic [1:0]            pd_bank_t;
  typedef logic [AddrWidth-1:0]  pd_addr_t;
  typedef logic [RowWidth-1:0]   pd_row_t;
  typedef logic [ColWidth-1:0]   pd_col_t;
  typedef logic [2:0]            pd_phase_t;

  // commands; the code is also the first five bits of a raw command record
  typedef enum logic [4:0] {
    CMD_NONE  = 5'd0,
    CMD_ACT   = 5'd1,
    CMD_RD    = 5'd2,
    CMD_WR    = 5'd3,
    CMD_PREAB = 5'd4,
    CMD_PRESB = 5'd5,
    CMD_PREPB = 5'd6,
    CMD_REFAB = 5'd7,
    CMD_REFSB = 5'd8,
    CMD_RFMAB = 5'd9,
    CMD_RFMSB = 5'd10,
    CMD_MRW   = 5'd11,
    CMD_MRR   = 5'd12,
    CMD_SRE   = 5'd13,
    CMD_SRX   = 5'd14,
    CMD_PDE   = 5'd15,
    CMD_PDX   = 5'd16
  } pd_cmd_e;

  // first byte of the records that are not commands
  typedef enum logic [7:0] {
    KIND_PAD       = 8'h00,
    KIND_SYNC      = 8'h11,
    KIND_GAP       = 8'h12,
    KIND_TIME_LOAD = 8'h13,
    KIND_VIOLATION = 8'h14,
    KIND_TRIGGER   = 8'h15,
    KIND_HOTROW    = 8'h16,
    KIND_TOPK      = 8'h17
  } pd_kind_e;

  // merge order among records of equal internal time
  typedef enum logic [2:0] {
    CLS_TIME_LOAD = 3'd0,
    CLS_COMMAND   = 3'd1,
    CLS_VIOLATION = 3'd2,
    CLS_TRIGGER   = 3'd3,
    CLS_GAP       = 3'd4,
    CLS_STATS     = 3'd5
  } pd_class_e;

  // where a gap record's losses happened
  typedef enum logic [2:0] {
    GAP_SKID      = 3'd0,
    GAP_TRACE     = 3'd1,
    GAP_VIOLATION = 3'd2,
    GAP_TRIGGER   = 3'd3,
    GAP_STATS     = 3'd4
  } pd_gap_src_e;

  // timing registers, one 16-bit value each, in nCK unless noted
  typedef enum logic [5:0] {
    T_RCD         = 6'd0,
    T_RP          = 6'd1,
    T_RAS         = 6'd2,
    T_RC          = 6'd3,
    T_RTP         = 6'd4,
    T_WRPRE       = 6'd5,
    T_CCD_L       = 6'd6,
    T_CCD_S       = 6'd7,
    T_CCD_L_WR    = 6'd8,
    T_CCD_S_WR    = 6'd9,
    T_RRD_L       = 6'd10,
    T_RRD_S       = 6'd11,
    T_FAW         = 6'd12,
    T_WTR_L       = 6'd13,
    T_WTR_S       = 6'd14,
    T_RTW         = 6'd15,
    T_RR_RANK     = 6'd16,
    T_WW_RANK     = 6'd17,
    T_RW_RANK     = 6'd18,
    T_WR_RANK     = 6'd19,
    T_PPD         = 6'd20,
    T_RFC         = 6'd21,
    T_RFCSB       = 6'd22,
    T_REFSBRD     = 6'd23,
    T_REFI        = 6'd24,
    T_REF_POSTPONE = 6'd25,
    T_REF_PULLIN  = 6'd26,
    T_RFM         = 6'd27,
    T_RFMSB       = 6'd28,
    T_RAAIMT      = 6'd29,
    T_RAAMMT      = 6'd30,
    T_RAA_REF_DEC = 6'd31,
    T_MRD         = 6'd32,
    T_MRR         = 6'd33,
    T_XP          = 6'd34,
    T_PD          = 6'd35,
    T_XS          = 6'd36,
    T_CSL         = 6'd37
  } pd_tparam_e;

  localparam int unsigned NumTimingRegs = 38;

  typedef logic [TimingRegWidth-1:0] pd_treg_t;
  typedef pd_treg_t [NumTimingRegs-1:0] pd_timing_t;

  // checker rules in priority order, the lowest number first
  typedef enum logic [5:0] {
    R_ILL_SR       = 6'd0,
    R_ILL_PD       = 6'd1,
    R_ILL_EXIT     = 6'd2,
    R_ILL_ACT_OPEN = 6'd3,
    R_ILL_CAS_CLOSED = 6'd4,
    R_ILL_REF_OPEN = 6'd5,
    R_ILL_REFSB_SET = 6'd6,
    R_REF_POSTPONE = 6'd7,
    R_REF_PULLIN   = 6'd8,
    R_RAA_MMT      = 6'd9,
    R_RFC          = 6'd10,
    R_RFCSB        = 6'd11,
    R_REFSBRD      = 6'd12,
    R_RFM          = 6'd13,
    R_RFMSB        = 6'd14,
    R_RC           = 6'd15,
    R_RAS          = 6'd16,
    R_RP           = 6'd17,
    R_RP_AP        = 6'd18,
    R_RCD          = 6'd19,
    R_RTP          = 6'd20,
    R_WRPRE        = 6'd21,
    R_CCD_L        = 6'd22,
    R_CCD_L_WR     = 6'd23,
    R_RRD_L        = 6'd24,
    R_WTR_L        = 6'd25,
    R_CCD_S        = 6'd26,
    R_CCD_S_WR     = 6'd27,
    R_RRD_S        = 6'd28,
    R_WTR_S        = 6'd29,
    R_RTW          = 6'd30,
    R_FAW          = 6'd31,
    R_PPD          = 6'd32,
    R_RR_RANK      = 6'd33,
    R_WW_RANK      = 6'd34,
    R_RW_RANK      = 6'd35,
    R_WR_RANK      = 6'd36,
    R_MRD          = 6'd37,
    R_MRR          = 6'd38,
    R_XP           = 6'd39,
    R_PD           = 6'd40,
    R_XS           = 6'd41,
    R_CSL          = 6'd42
  } pd_rule_e;

  localparam int unsigned NumRules = 43;

  typedef logic [63:0] pd_rule_mask_t;

  // one tap slot, as the scheduler issued it
  typedef struct packed {
    logic     valid;
    pd_cmd_e  cmd;
    logic     ap;
    pd_rank_t rank;
    pd_bg_t   bg;
    pd_bank_t bank;
    pd_addr_t addr;
  } pd_slot_t;

  // one command out of the skid buffer, in time order
  typedef struct packed {
    logic      valid;
    pd_cmd_e   cmd;
    logic      ap;
    pd_rank_t  rank;
    pd_bg_t    bg;
    pd_bank_t  bank;
    pd_addr_t  addr;
    pd_itime_t itime;
    pd_ts_t    ts;
    logic      row_known;
    pd_row_t   row;
  } pd_lane_t;

  typedef pd_lane_t [NumLanes-1:0] pd_lanes_t;

  // skid-buffer losses of one clock
  typedef struct packed {
    logic      valid;
    logic [3:0] count;
    logic [MaxRanks-1:0] ranks;
    // each rank's first drop, within the one tap clock of the drops
    pd_phase_t [MaxRanks-1:0] first_phase;
    pd_itime_t first_itime;
    pd_ts_t    first_ts;
    pd_itime_t last_itime;
    pd_ts_t    last_ts;
  } pd_drop_t;

  // a command-stream record, byte 0 in bits 7:0
  typedef struct packed {
    logic                     valid;
    pd_itime_t                itime;
    pd_ts_t                   ts;
    pd_class_e                cls;
    pd_subch_t                subch;
    logic [4:0]               len;
    logic [CmdRecBytes*8-1:0] data;
  } pd_crec_t;

  // a record of any kind, byte 0 in bits 7:0
  typedef struct packed {
    logic                     valid;
    pd_itime_t                itime;
    pd_ts_t                   ts;
    pd_class_e                cls;
    pd_subch_t                subch;
    logic [5:0]               len;
    logic [MaxRecBytes*8-1:0] data;
  } pd_rec_t;

  // one 512-bit trace line
  typedef struct packed {
    logic                valid;
    logic [LineBits-1:0] data;
  } pd_line_t;

  // codec state of one subchannel, in the byte order of a sync record's context
  localparam int unsigned CodecCtxBytes = 16;
  localparam int unsigned LocWidth      = 9;

  typedef struct packed {
    logic [4:0]          zero;
    logic [ColWidth-1:0] spacing;
    logic                col_ap;
    logic                col_write;
    logic [LocWidth-1:0] col_loc;
    pd_col_t             col;
    pd_row_t             act_row;
    logic [7:0]          delta;
    pd_ts_t              ts;
  } pd_codec_ctx_t;

  // one record of a bundle, as the codec's second stage takes it
  typedef struct packed {
    logic                valid;
    logic                gap;
    pd_itime_t           itime;
    pd_ts_t              ts;
    logic [4:0]          cmd;
    logic                ap;
    pd_rank_t            rank;
    pd_bg_t              bg;
    pd_bank_t            bank;
    pd_row_t             field;
    pd_col_t             col;
    logic                row_valid;
    logic                held_valid;
    pd_row_t             held_row;
    logic                pair_near;
    logic [15:0]         pair_delta;
  } pd_codec_in_t;

  // refresh run of one subchannel that has not been written yet
  localparam int unsigned RunMembers = 17;

  typedef struct packed {
    logic        valid;
    logic [4:0]  count;
    logic [1:0]  step;
    logic [15:0] spacing;
    logic [4:0]  cmd;
    logic        ap;
    pd_rank_t    rank;
    pd_bg_t      bg;
    pd_bank_t    bank;
    logic        first_near;
    logic [15:0] first_delta;
    logic        first_forced;
    logic [47:0] first_ts;
    pd_itime_t   last_itime;
    pd_ts_t      last_ts;
    pd_rank_t    last_rank;
    pd_bank_t    last_bank;
  } pd_codec_run_t;

  // Whether x equals y + 1 in the low width bits, without a carry chain: bit
  // k of y + 1 is y[k] flipped when every bit below it is one.
  function automatic logic codec_is_next(logic [47:0] x, logic [47:0] y, int unsigned width);
    logic [47:0] ones_below;
    logic [47:0] in_width;
    ones_below[0] = 1'b1;
    for (int bit_index = 1; bit_index < 48; bit_index++) begin
      ones_below[bit_index] = &(y | ~((48'd1 << bit_index) - 1));
    end
    for (int bit_index = 0; bit_index < 48; bit_index++) begin
      in_width[bit_index] = bit_index < width;
    end
    return ((x ^ y ^ ones_below) & in_width) == '0;
  endfunction

  // A later record's delta to an earlier one is codable when the internal
  // time moved less than 2^16 and the timestamp moved the same, so that no
  // time load lies between them. Only 16-bit subtracts are needed.
  function automatic logic [16:0] codec_delta(pd_itime_t later_itime, pd_itime_t earlier_itime,
                                               pd_ts_t later_ts, pd_ts_t earlier_ts,
                                               int unsigned ts_width);
    logic [16:0] itime_low;
    logic [16:0] ts_low;
    logic [47:0] ts_mask;
    logic        itime_ok;
    logic        ts_ok;
    itime_low = {1'b0, later_itime[15:0]} - {1'b0, earlier_itime[15:0]};
    ts_low    = {1'b0, later_ts[15:0]} - {1'b0, earlier_ts[15:0]};
    for (int bit_index = 0; bit_index < 48; bit_index++) begin
      ts_mask[bit_index] = bit_index + 16 < ts_width;
    end
    itime_ok = itime_low[16] ? codec_is_next(later_itime[63:16], earlier_itime[63:16], 48)
                             : later_itime[63:16] == earlier_itime[63:16];
    ts_ok = ts_low[16] ? codec_is_next(later_ts[63:16], earlier_ts[63:16], ts_width - 16)
                       : ((later_ts[63:16] ^ earlier_ts[63:16]) & ts_mask) == '0;
    return {itime_ok && ts_ok && itime_low[15:0] == ts_low[15:0], itime_low[15:0]};
  endfunction

  // control fields of CTRL
  typedef struct packed {
    logic capture;
    logic codec;
    logic check;
    logic stats;
    logic mode;
    logic axi_mode;
  } pd_ctrl_t;

  // violation event out of the checker, before formatting
  typedef struct packed {
    logic          valid;
    pd_rule_e      rule;
    pd_rule_mask_t others;
    pd_subch_t     subch;
    pd_rank_t      rank;
    pd_bg_t        bg;
    pd_bank_t      bank;
    pd_cmd_e       first_cmd;
    pd_cmd_e       second_cmd;
    pd_itime_t     first_itime;
    pd_itime_t     second_itime;
    pd_ts_t        first_ts;
    pd_ts_t        second_ts;
    logic          straddle;
    logic [SpacingWidth-1:0] measured;
    logic [SpacingWidth-1:0] programmed;
  } pd_viol_t;

  // checked pair margin, measured minus programmed, saturated
  typedef struct packed {
    logic        valid;
    logic signed [SpacingWidth:0] margin;
    pd_rule_e    rule;
    pd_subch_t   subch;
    pd_rank_t    rank;
    pd_bg_t      bg;
    pd_bank_t    bank;
    pd_ts_t      ts;
  } pd_margin_t;

  // APB4 subordinate
  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic [2:0]              pprot;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [ApbDataWidth-1:0] pwdata;
    logic [3:0]              pstrb;
  } pd_apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } pd_apb_rsp_t;

  // register windows of the units, 4 KiB each from UnitRegBase
  localparam int unsigned UnitRegBase     = 'h1000;
  localparam int unsigned UnitRegWords    = 1024;
  localparam int unsigned UnitAddrWidth   = 10;
  localparam int unsigned NumUnitWindows  = 4;
  localparam int unsigned UnitTrigger     = 0;
  localparam int unsigned UnitTracePath   = 1;
  localparam int unsigned UnitStats       = 2;
  localparam int unsigned UnitDrain       = 3;

  // One access to a unit's registers. addr and wdata are held from the
  // access's first clock to its last. read is high in the first access clock
  // of a read, write in the clock at whose end the write takes effect. A
  // write reaches the unit whether or not its word holds a register.
  typedef struct packed {
    logic                     read;
    logic                     write;
    logic [UnitAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0]  wdata;
  } pd_ureg_req_t;

  // registered from addr, one clock behind it: hit names a register of the unit
  typedef struct packed {
    logic                    hit;
    logic [ApbDataWidth-1:0] rdata;
  } pd_ureg_rsp_t;

  // AXI4 manager, default build of 256 data bits
  localparam int unsigned DefAxiAddrWidth = 48;
  localparam int unsigned DefAxiIdWidth   = 4;

  typedef struct packed {
    logic [DefAxiIdWidth-1:0]   id;
    logic [DefAxiAddrWidth-1:0] addr;
    logic [7:0]                 len;
    logic [2:0]                 size;
    logic [1:0]                 burst;
    logic                       lock;
    logic [3:0]                 cache;
    logic [2:0]                 prot;
    logic [3:0]                 qos;
    logic [3:0]                 region;
  } pd_axi_ax_t;

  typedef struct packed {
    logic [DefAxiIdWidth-1:0] id;
    logic [1:0]               resp;
  } pd_axi_b_t;

  typedef struct packed {
    logic [DefAxiIdWidth-1:0] id;
    logic [255:0]             data;
    logic [1:0]               resp;
    logic                     last;
  } pd_axi_r256_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } pd_axi_w256_t;

  typedef struct packed {
    pd_axi_ax_t   aw;
    logic         aw_valid;
    pd_axi_w256_t w;
    logic         w_valid;
    logic         b_ready;
    pd_axi_ax_t   ar;
    logic         ar_valid;
    logic         r_ready;
  } pd_axi_req_t;

  typedef struct packed {
    logic         aw_ready;
    logic         w_ready;
    pd_axi_b_t    b;
    logic         b_valid;
    logic         ar_ready;
    pd_axi_r256_t r;
    logic         r_valid;
  } pd_axi_rsp_t;

  // AXI4 manager, 128 data bits for the minimum build
  typedef struct packed {
    logic [DefAxiIdWidth-1:0] id;
    logic [127:0]             data;
    logic [1:0]               resp;
    logic                     last;
  } pd_axi_r128_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } pd_axi_w128_t;

  typedef struct packed {
    pd_axi_ax_t   aw;
    logic         aw_valid;
    pd_axi_w128_t w;
    logic         w_valid;
    logic         b_ready;
    pd_axi_ax_t   ar;
    logic         ar_valid;
    logic         r_ready;
  } pd_axi_req128_t;

  typedef struct packed {
    logic         aw_ready;
    logic         w_ready;
    pd_axi_b_t    b;
    logic         b_valid;
    logic         ar_ready;
    pd_axi_r128_t r;
    logic         r_valid;
  } pd_axi_rsp128_t;

  // AXI4 manager, 512 data bits for the maximum build
  typedef struct packed {
    logic [DefAxiIdWidth-1:0] id;
    logic [511:0]             data;
    logic [1:0]               resp;
    logic                     last;
  } pd_axi_r512_t;

  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } pd_axi_w512_t;

  typedef struct packed {
    pd_axi_ax_t   aw;
    logic         aw_valid;
    pd_axi_w512_t w;
    logic         w_valid;
    logic         b_ready;
    pd_axi_ax_t   ar;
    logic         ar_valid;
    logic         r_ready;
  } pd_axi_req512_t;

  typedef struct packed {
    logic         aw_ready;
    logic         w_ready;
    pd_axi_b_t    b;
    logic         b_valid;
    logic         ar_ready;
    pd_axi_r512_t r;
    logic         r_valid;
  } pd_axi_rsp512_t;

  // helpers
  function automatic logic is_two_ck(pd_cmd_e cmd);
    return cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MRW, CMD_MRR};
  endfunction

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

endpackage
