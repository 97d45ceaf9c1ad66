package pd_chk_pkg;

  localparam int unsigned NumLanes     = pd_pkg::NumLanes;
  localparam int unsigned LaneSrcWidth = 3;
  localparam int unsigned RegWidth     = pd_pkg::TimingRegWidth + 1;
  localparam int unsigned MarginWidth  = pd_pkg::SpacingWidth + 1;
  localparam int unsigned CountWidth   = 18;

  // negated RAA decrement of n_ref refreshes and n_rfm RFMs, as [n_ref][n_rfm]
  typedef logic [NumLanes:0][NumLanes:0][CountWidth+2:0] pd_raa_steps_t;

  // status of one rule check; for a legality rule CHECK means the condition holds
  typedef enum logic [1:0] {
    CHK_NONE  = 2'd0,
    CHK_SKIP  = 2'd1,
    CHK_CHECK = 2'd2
  } pd_chk_st_e;

  typedef enum logic [1:0] {
    BANK_UNKNOWN = 2'd0,
    BANK_OPEN    = 2'd1,
    BANK_CLOSED  = 2'd2
  } pd_bank_st_e;

  typedef enum logic [1:0] {
    POWER_UNKNOWN = 2'd0,
    POWER_ACTIVE  = 2'd1,
    POWER_DOWN    = 2'd2,
    POWER_SELF    = 2'd3
  } pd_power_e;

  // Reference slots of a lane. The command kind decides what a slot holds:
  //   slot  ACT            RD            WR            PRE           REF, RFM, SRE  SRX, PDX
  //   0     bank ACT       bank ACT      bank ACT      open ACT      open ACT
  //   1     closer         closer        closer                      last refresh   last exit
  //   2     group ACT      group RD      group WR      covered RD    REFsb index    SRE or PDE
  //   3     other ACT      other RD      other WR      covered WR
  //   4     fourth ACT     group WR      rank RD       rank PRE
  //   5     REFsb index    other WR      rank WR
  //   6     rank REFsb     rank RD       rank RD                     rank REFsb
  //   7     RFMsb index    rank WR
  // "other" is the latest of the rank in another bank group, "rank RD" and
  // "rank WR" in slots 5 to 7 the latest of another rank. Slots 8 to 14 hold
  // the rank's last REFab, RFMab, MRW, MRR, PDX, SRX and power-state entry for
  // every command.
  localparam int unsigned SlotBank    = 0;
  localparam int unsigned SlotClose   = 1;
  localparam int unsigned SlotRefab   = 8;
  localparam int unsigned SlotRfmab   = 9;
  localparam int unsigned SlotMrw     = 10;
  localparam int unsigned SlotMrr     = 11;
  localparam int unsigned SlotPdx     = 12;
  localparam int unsigned SlotSrx     = 13;
  localparam int unsigned SlotPower   = 14;
  localparam int unsigned NumSlots    = 15;
  localparam int unsigned NumLegal    = 7;

  // Stored reference times keep the low StampWidth bits of the internal time.
  // The top two bits are the epoch (2^24 CK), and a stamp turns stale when the
  // released time is two epochs on, so a live stamp is less than 2^25 CK old
  // and its difference to any later lane never aliases.
  localparam int unsigned StampWidth = pd_pkg::SpacingWidth + 2;

  typedef logic [StampWidth-1:0] pd_stamp_t;
  typedef logic [1:0]            pd_epoch_t;

  // A reference leaves the tracker as a stamp. The rule evaluation forms its
  // spacing to the lane, so no full time is rebuilt in the tables' clock.
  typedef struct packed {
    pd_chk_st_e        st;
    logic              stale;
    pd_stamp_t         stamp;
    pd_pkg::pd_cmd_e   cmd;
    pd_pkg::pd_bg_t    bg;
    pd_pkg::pd_bank_t  bank;
  } pd_ref_t;

  typedef struct packed {
    logic valid;
    logic act;
    logic rd;
    logic wr;
    logic cas;
    logic ap;
    logic pre;
    logic refab;
    logic refsb;
    logic rfmab;
    logic rfmsb;
    logic mrw;
    logic mrr;
    logic sre;
    logic srx;
    logic pde;
    logic pdx;
    logic all_banks;
    logic index_banks;
  } pd_cmd_dec_t;

  // low bits of internal times that lie within a few clocks of each other
  localparam int unsigned OrderWidth = 16;

  // lane positions, one bit per position 0 to NumLanes
  typedef logic [NumLanes:0] pd_hit_t;

  // Tracker fields become unknown before lane 0 (clear), and a rank's fields
  // before every position at which a skid drop of the rank falls. A drop is
  // late when it is later than the rank's refresh deadline, so a debt rise
  // between the same two lanes goes ahead of it.
  typedef struct packed {
    logic                                 clear;
    pd_hit_t [pd_pkg::MaxRanks-1:0]       early;
    pd_hit_t [pd_pkg::MaxRanks-1:0]       late;
  } pd_barrier_t;

  // one lane after the tracker
  typedef struct packed {
    pd_pkg::pd_lane_t               lane;
    logic                           check;
    pd_cmd_dec_t                    dec;
    pd_ref_t [NumSlots-1:0]         slot;
    pd_chk_st_e [NumLegal-1:0]      legal;
    pd_chk_st_e                     pullin;
    pd_pkg::pd_itime_t              prev_itime;
    logic signed [CountWidth-1:0]   ahead;
  } pd_chk_lane_t;

  // a rise of one rank's refresh debt, and the same after evaluation
  typedef struct packed {
    logic                         valid;
    logic signed [CountWidth-1:0] debt;
    pd_pkg::pd_itime_t            itime;
  } pd_rise_t;

  typedef struct packed {
    logic                         valid;
    logic                         broken;
    logic signed [CountWidth-1:0] debt;
    pd_pkg::pd_itime_t            itime;
    pd_pkg::pd_ts_t               ts;
  } pd_rise_eval_t;

  // one checked pair offered to the margin minimum
  typedef struct packed {
    logic                           valid;
    logic signed [MarginWidth-1:0]  margin;
    pd_pkg::pd_rule_e               rule;
    pd_pkg::pd_subch_t              subch;
    pd_pkg::pd_rank_t               rank;
    pd_pkg::pd_bg_t                 bg;
    pd_pkg::pd_bank_t               bank;
    pd_pkg::pd_itime_t              itime;
    pd_pkg::pd_ts_t                 ts;
  } pd_mcand_t;


  localparam int unsigned HighWidth = pd_pkg::ITimeWidth - pd_pkg::SpacingWidth;

  // one lane after rule evaluation
  typedef struct packed {
    pd_pkg::pd_lane_t                                 lane;
    logic                                             act;
    logic [pd_pkg::NumRules-1:0]                      broken;
    logic [pd_pkg::NumRules-1:0]                      skip;
    logic [pd_pkg::NumRules-1:0]                      checked;
    logic [NumSlots-1:0][pd_pkg::SpacingWidth-1:0]    spacing;
    pd_pkg::pd_cmd_e [NumSlots-1:0]                   cmd;
    pd_pkg::pd_bg_t [NumSlots-1:0]                    bg;
    pd_pkg::pd_bank_t [NumSlots-1:0]                  bank;
    logic                                             full_wide;
    pd_pkg::pd_itime_t                                full_itime;
    pd_pkg::pd_cmd_e                                  full_cmd;
    pd_pkg::pd_bg_t                                   full_bg;
    pd_pkg::pd_bank_t                                 full_bank;
    logic [pd_pkg::SpacingWidth-1:0]                  full_spacing;
    pd_pkg::pd_ts_t                                   offset;
    logic [HighWidth-1:0]                             itime_high_dec;
    logic [HighWidth-1:0]                             ts_high_dec;
    logic                                             load_valid;
    logic [pd_pkg::SpacingWidth-1:0]                  load_gap;
    logic                                             load_wide;
    logic signed [CountWidth-1:0]                     ahead;
  } pd_eval_t;

  // postponement check after evaluation
  typedef struct packed {
    logic                  valid;
    logic                  check;
    logic                  broken;
    pd_pkg::pd_rank_t      rank;
    pd_pkg::pd_itime_t     itime;
    pd_pkg::pd_ts_t        ts;
    pd_pkg::pd_itime_t     ref_itime;
    pd_pkg::pd_cmd_e       ref_cmd;
    logic signed [CountWidth-1:0] debt;
    pd_pkg::pd_ts_t        offset;
    logic                  straddle;
  } pd_post_eval_t;

  // Time loads are kept by clock, since at most one takes effect in a clock.
  // A load reaches the checker two clocks before the lanes of its clock, and
  // the rule evaluation takes a lane one clock after its arrival (two with
  // InputStage). The window spans that distance and the skid buffer's longest
  // wait, (SkidDepth * NumSubch - 1) / NumLanes clocks, which no rise exceeds
  // either.
  localparam int unsigned PhaseWidth    = $clog2(pd_pkg::PhasesPerClock);
  localparam int unsigned ClockWidth    = pd_pkg::ITimeWidth - PhaseWidth;
  localparam int unsigned MaxLoadWindow = 64;

  typedef logic [ClockWidth-1:0]            pd_clock_t;
  typedef logic [MaxLoadWindow-1:0]         pd_load_bits_t;
  typedef logic [$clog2(MaxLoadWindow)-1:0] pd_load_index_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned load_window(pd_pkg::pd_cfg_t cfg, bit input_stage);
    return (cfg.SkidDepth * cfg.NumSubch - 1) / NumLanes + 3 + int'(input_stage);
  endfunction

  // Clocks from a load to a lane, up to the spacing's saturation. The top bit
  // marks a distance at or past it. The bits above the window's index are
  // also kept plus one, for the carry of a lane's distance to the tail.
  localparam int unsigned LoadAgeWidth     = pd_pkg::SpacingWidth - PhaseWidth + 1;
  localparam int unsigned LoadAgeLowWidth  = $clog2(MaxLoadWindow);
  localparam int unsigned LoadAgeHighWidth = LoadAgeWidth - LoadAgeLowWidth;

  typedef logic [LoadAgeWidth-1:0]     pd_load_age_t;
  typedef logic [LoadAgeHighWidth-1:0] pd_load_age_high_t;

  // The clock of the window's oldest bit, which lies below clock 0 (wrapped)
  // in the first clocks after reset, and the newest load that has left it,
  // with the clocks from it to the tail.
  typedef struct packed {
    logic              wrapped;
    pd_clock_t         tail;
    logic              old_valid;
    pd_clock_t         old;
    pd_load_age_t      old_age;
    pd_load_age_high_t old_age_next;
  } pd_load_far_t;

  function automatic pd_clock_t clock_of(pd_pkg::pd_itime_t itime);
    return itime[pd_pkg::ITimeWidth-1:PhaseWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // window bits at or past an index, the loads at or before that clock
  function automatic pd_load_bits_t loads_from(pd_load_index_t index);
    pd_load_bits_t mask;
    for (int unsigned j = 0; j < MaxLoadWindow; j++) begin
      mask[j] = pd_load_index_t'(j) >= index;
    end
    return mask;
  endfunction

  // lowest set bit, the newest of the loads
  function automatic pd_load_index_t first_load(pd_load_bits_t loads);
    pd_load_index_t index;
    index = '0;
    for (int j = MaxLoadWindow - 1; j >= 0; j--) begin
      if (loads[j]) begin
        index = pd_load_index_t'(j);
      end
    end
    return index;
  endfunction

  // a clock no later than the anchor lies in the window
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic past_tail(pd_clock_t clock, pd_load_far_t far);
    return far.wrapped || clock >= far.tail;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Window index of a clock, the anchor less the clock's low bits. Only the
  // bits of the caller's index width are meaningful.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pd_load_index_t window_index(pd_load_index_t anchor, pd_clock_t clock);
    return anchor - pd_load_index_t'(clock);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Loads after a reference kept at full width: the window bits past its
  // index, or every bit when it lies before the tail, and whether the newest
  // load that has left the window follows it.
  typedef struct packed {
    pd_load_bits_t after;
    logic          kept;
  } pd_loads_after_t;

  function automatic pd_loads_after_t loads_after(pd_clock_t clock, pd_load_index_t index,
                                                  pd_load_far_t far);
    pd_loads_after_t loads;
    loads.after = past_tail(clock, far) ? ~loads_from(index) : '1;
    loads.kept  = far.old_valid && clock < far.old;
    return loads;
  endfunction

  // the same for any clock, for assertions
  function automatic logic in_window(pd_clock_t clock, pd_clock_t tail, int unsigned size);
    pd_clock_t distance;
    distance = clock - tail;
    return distance < pd_clock_t'(size);
  endfunction

  // helpers take whole structs and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pd_cmd_dec_t decode(pd_pkg::pd_lane_t lane, logic in_range);
    pd_cmd_dec_t dec;
    dec             = '0;
    dec.act         = lane.cmd == pd_pkg::CMD_ACT;
    dec.rd          = lane.cmd == pd_pkg::CMD_RD;
    dec.wr          = lane.cmd == pd_pkg::CMD_WR;
    dec.cas         = dec.rd || dec.wr;
    dec.ap          = dec.cas && lane.ap;
    dec.pre         = lane.cmd inside {pd_pkg::CMD_PREAB, pd_pkg::CMD_PRESB, pd_pkg::CMD_PREPB};
    dec.refab       = lane.cmd == pd_pkg::CMD_REFAB;
    dec.refsb       = lane.cmd == pd_pkg::CMD_REFSB;
    dec.rfmab       = lane.cmd == pd_pkg::CMD_RFMAB;
    dec.rfmsb       = lane.cmd == pd_pkg::CMD_RFMSB;
    dec.mrw         = lane.cmd == pd_pkg::CMD_MRW;
    dec.mrr         = lane.cmd == pd_pkg::CMD_MRR;
    dec.sre         = lane.cmd == pd_pkg::CMD_SRE;
    dec.srx         = lane.cmd == pd_pkg::CMD_SRX;
    dec.pde         = lane.cmd == pd_pkg::CMD_PDE;
    dec.pdx         = lane.cmd == pd_pkg::CMD_PDX;
    dec.all_banks   = lane.cmd inside {pd_pkg::CMD_PREAB, pd_pkg::CMD_REFAB, pd_pkg::CMD_RFMAB,
                                       pd_pkg::CMD_SRE};
    dec.index_banks = lane.cmd inside {pd_pkg::CMD_PRESB, pd_pkg::CMD_REFSB, pd_pkg::CMD_RFMSB};
    dec.valid       = lane.valid && in_range &&
                      lane.cmd inside {[pd_pkg::CMD_ACT : pd_pkg::CMD_PDX]};
    if (!dec.valid) begin
      dec = '0;
    end
    return dec;
  endfunction

  // drop positions of one rank
  function automatic pd_hit_t drop_hit(pd_barrier_t barrier, int unsigned rank);
    return barrier.early[rank] | barrier.late[rank];
  endfunction

  // a drop of the rank falls just before lane position pos
  function automatic logic drop_at(pd_barrier_t barrier, int unsigned rank, int unsigned pos);
    return barrier.early[rank][pos] || barrier.late[rank][pos];
  endfunction

  // as drop_at, for the drops that are (late) or are not later than the deadline
  function automatic logic drop_at_order(pd_barrier_t barrier, int unsigned rank,
                                         int unsigned pos, logic late);
    return late ? barrier.late[rank][pos] : barrier.early[rank][pos];
  endfunction

  // lane j can serve lane k as a reference in a scope that the drops hit
  function automatic logic lane_usable(pd_hit_t hit, int unsigned j, int unsigned k);
    logic result;
    result = j < k;
    for (int unsigned p = 0; p <= NumLanes; p++) begin
      if (hit[p] && j < p && p <= k) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  // the table can serve lane k
  function automatic logic table_usable(pd_barrier_t barrier, pd_hit_t hit, int unsigned k);
    logic result;
    result = !barrier.clear;
    for (int unsigned p = 0; p <= k; p++) begin
      if (hit[p]) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  // a write by lane j survives the end of the clock
  function automatic logic lane_survives(pd_hit_t hit, int unsigned j);
    logic result;
    result = 1'b1;
    for (int unsigned p = j + 1; p <= NumLanes; p++) begin
      if (hit[p]) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic logic marked(pd_barrier_t barrier, pd_hit_t hit);
    return barrier.clear || |hit;
  endfunction

  // slot that holds the reference of a rule
  function automatic int unsigned rule_slot(pd_pkg::pd_rule_e rule);
    case (rule)
      pd_pkg::R_ILL_SR, pd_pkg::R_ILL_PD:                              return SlotPower;
      pd_pkg::R_ILL_EXIT, pd_pkg::R_ILL_CAS_CLOSED, pd_pkg::R_REF_PULLIN,
      pd_pkg::R_RP, pd_pkg::R_RP_AP:                                   return SlotClose;
      pd_pkg::R_ILL_ACT_OPEN, pd_pkg::R_ILL_REF_OPEN, pd_pkg::R_RAA_MMT,
      pd_pkg::R_RC, pd_pkg::R_RAS, pd_pkg::R_RCD:                      return SlotBank;
      pd_pkg::R_ILL_REFSB_SET, pd_pkg::R_RTP, pd_pkg::R_CCD_L, pd_pkg::R_CCD_L_WR,
      pd_pkg::R_RRD_L, pd_pkg::R_PD, pd_pkg::R_CSL:                    return 2;
      pd_pkg::R_WRPRE, pd_pkg::R_CCD_S, pd_pkg::R_CCD_S_WR, pd_pkg::R_RRD_S: return 3;
      pd_pkg::R_FAW, pd_pkg::R_WTR_L, pd_pkg::R_RTW, pd_pkg::R_PPD:   return 4;
      pd_pkg::R_RFCSB, pd_pkg::R_WTR_S, pd_pkg::R_WW_RANK:             return 5;
      pd_pkg::R_REFSBRD, pd_pkg::R_RR_RANK, pd_pkg::R_RW_RANK:         return 6;
      pd_pkg::R_RFMSB, pd_pkg::R_WR_RANK:                              return 7;
      pd_pkg::R_RFC:                                                   return SlotRefab;
      pd_pkg::R_RFM:                                                   return SlotRfmab;
      pd_pkg::R_MRD:                                                   return SlotMrw;
      pd_pkg::R_MRR:                                                   return SlotMrr;
      pd_pkg::R_XP:                                                    return SlotPdx;
      pd_pkg::R_XS:                                                    return SlotSrx;
      default:                                                         return SlotPower;
    endcase
  endfunction

  // the timing rule constrains this command kind (RP and RP_AP also need the closer)
  function automatic logic timing_applies(pd_pkg::pd_rule_e rule, pd_cmd_dec_t dec,
                                          pd_pkg::pd_cmd_e closer);
    logic by_ap;
    by_ap = closer inside {pd_pkg::CMD_RD, pd_pkg::CMD_WR};
    case (rule)
      pd_pkg::R_RFC, pd_pkg::R_RFM, pd_pkg::R_MRD, pd_pkg::R_MRR, pd_pkg::R_XP,
      pd_pkg::R_XS:                                        return dec.valid;
      pd_pkg::R_RFCSB, pd_pkg::R_RFMSB, pd_pkg::R_RC, pd_pkg::R_RRD_L, pd_pkg::R_RRD_S,
      pd_pkg::R_FAW:                                       return dec.act;
      pd_pkg::R_REFSBRD:                                   return dec.act || dec.refsb;
      pd_pkg::R_RAS, pd_pkg::R_RTP, pd_pkg::R_WRPRE, pd_pkg::R_PPD: return dec.pre;
      pd_pkg::R_RP:                                        return dec.act && !by_ap;
      pd_pkg::R_RP_AP:                                     return dec.act && by_ap;
      pd_pkg::R_RCD:                                       return dec.cas;
      pd_pkg::R_CCD_L, pd_pkg::R_WTR_L, pd_pkg::R_CCD_S, pd_pkg::R_WTR_S,
      pd_pkg::R_RR_RANK, pd_pkg::R_WR_RANK:                return dec.rd;
      pd_pkg::R_CCD_L_WR, pd_pkg::R_CCD_S_WR, pd_pkg::R_RTW, pd_pkg::R_WW_RANK,
      pd_pkg::R_RW_RANK:                                   return dec.wr;
      pd_pkg::R_PD:                                        return dec.pdx;
      pd_pkg::R_CSL:                                       return dec.srx;
      default:                                             return 1'b0;
    endcase
  endfunction

  // register a timing rule is checked against
  function automatic logic [RegWidth-1:0] rule_reg(pd_pkg::pd_rule_e rule,
                                                   pd_pkg::pd_timing_t timing,
                                                   pd_pkg::pd_cmd_e closer);
    logic [RegWidth-1:0] value;
    value = '0;
    case (rule)
      pd_pkg::R_RFC:      value = RegWidth'(timing[pd_pkg::T_RFC]);
      pd_pkg::R_RFCSB:    value = RegWidth'(timing[pd_pkg::T_RFCSB]);
      pd_pkg::R_REFSBRD:  value = RegWidth'(timing[pd_pkg::T_REFSBRD]);
      pd_pkg::R_RFM:      value = RegWidth'(timing[pd_pkg::T_RFM]);
      pd_pkg::R_RFMSB:    value = RegWidth'(timing[pd_pkg::T_RFMSB]);
      pd_pkg::R_RC:       value = RegWidth'(timing[pd_pkg::T_RC]);
      pd_pkg::R_RAS:      value = RegWidth'(timing[pd_pkg::T_RAS]);
      pd_pkg::R_RP:       value = RegWidth'(timing[pd_pkg::T_RP]);
      pd_pkg::R_RP_AP:    value = RegWidth'(closer == pd_pkg::CMD_WR ? timing[pd_pkg::T_WRPRE]
                                                                     : timing[pd_pkg::T_RTP]) +
                                  RegWidth'(timing[pd_pkg::T_RP]);
      pd_pkg::R_RCD:      value = RegWidth'(timing[pd_pkg::T_RCD]);
      pd_pkg::R_RTP:      value = RegWidth'(timing[pd_pkg::T_RTP]);
      pd_pkg::R_WRPRE:    value = RegWidth'(timing[pd_pkg::T_WRPRE]);
      pd_pkg::R_CCD_L:    value = RegWidth'(timing[pd_pkg::T_CCD_L]);
      pd_pkg::R_CCD_L_WR: value = RegWidth'(timing[pd_pkg::T_CCD_L_WR]);
      pd_pkg::R_RRD_L:    value = RegWidth'(timing[pd_pkg::T_RRD_L]);
      pd_pkg::R_WTR_L:    value = RegWidth'(timing[pd_pkg::T_WTR_L]);
      pd_pkg::R_CCD_S:    value = RegWidth'(timing[pd_pkg::T_CCD_S]);
      pd_pkg::R_CCD_S_WR: value = RegWidth'(timing[pd_pkg::T_CCD_S_WR]);
      pd_pkg::R_RRD_S:    value = RegWidth'(timing[pd_pkg::T_RRD_S]);
      pd_pkg::R_WTR_S:    value = RegWidth'(timing[pd_pkg::T_WTR_S]);
      pd_pkg::R_RTW:      value = RegWidth'(timing[pd_pkg::T_RTW]);
      pd_pkg::R_FAW:      value = RegWidth'(timing[pd_pkg::T_FAW]);
      pd_pkg::R_PPD:      value = RegWidth'(timing[pd_pkg::T_PPD]);
      pd_pkg::R_RR_RANK:  value = RegWidth'(timing[pd_pkg::T_RR_RANK]);
      pd_pkg::R_WW_RANK:  value = RegWidth'(timing[pd_pkg::T_WW_RANK]);
      pd_pkg::R_RW_RANK:  value = RegWidth'(timing[pd_pkg::T_RW_RANK]);
      pd_pkg::R_WR_RANK:  value = RegWidth'(timing[pd_pkg::T_WR_RANK]);
      pd_pkg::R_MRD:      value = RegWidth'(timing[pd_pkg::T_MRD]);
      pd_pkg::R_MRR:      value = RegWidth'(timing[pd_pkg::T_MRR]);
      pd_pkg::R_XP:       value = RegWidth'(timing[pd_pkg::T_XP]);
      pd_pkg::R_PD:       value = RegWidth'(timing[pd_pkg::T_PD]);
      pd_pkg::R_XS:       value = RegWidth'(timing[pd_pkg::T_XS]);
      pd_pkg::R_CSL:      value = RegWidth'(timing[pd_pkg::T_CSL]);
      default:            value = '0;
    endcase
    return value;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // one field of a lane by a computed index; an index past the lanes reads zero
  function automatic pd_pkg::pd_itime_t itime_at(pd_pkg::pd_lanes_t lanes,
                                                 logic [LaneSrcWidth-1:0] index);
    pd_pkg::pd_itime_t value;
    value = '0;
    for (int unsigned j = 0; j < NumLanes; j++) begin
      value = value | ({pd_pkg::ITimeWidth{index == LaneSrcWidth'(j)}} & lanes[j].itime);
    end
    return value;
  endfunction

  function automatic pd_pkg::pd_cmd_e cmd_at(pd_pkg::pd_lanes_t lanes,
                                             logic [LaneSrcWidth-1:0] index);
    logic [4:0] value;
    value = '0;
    for (int unsigned j = 0; j < NumLanes; j++) begin
      value = value | ({5{index == LaneSrcWidth'(j)}} & lanes[j].cmd);
    end
    return pd_pkg::pd_cmd_e'(value);
  endfunction

  function automatic pd_pkg::pd_addr_t addr_at(pd_pkg::pd_lanes_t lanes,
                                               logic [LaneSrcWidth-1:0] index);
    pd_pkg::pd_addr_t value;
    value = '0;
    for (int unsigned j = 0; j < NumLanes; j++) begin
      value = value | ({pd_pkg::AddrWidth{index == LaneSrcWidth'(j)}} & lanes[j].addr);
    end
    return value;
  endfunction

  // rank, bank group and bank of a lane, {rank, bg, bank}
  function automatic logic [8:0] place_at(pd_pkg::pd_lanes_t lanes,
                                          logic [LaneSrcWidth-1:0] index);
    logic [8:0] value;
    value = '0;
    for (int unsigned j = 0; j < NumLanes; j++) begin
      value = value | ({9{index == LaneSrcWidth'(j)}} & {lanes[j].rank, lanes[j].bg, lanes[j].bank});
    end
    return value;
  endfunction

  // the newest lane of a mask, {found, index}
  function automatic logic [LaneSrcWidth:0] newest(logic [NumLanes-1:0] mask);
    logic [LaneSrcWidth:0] result;
    result = '0;
    for (int unsigned j = 0; j < NumLanes; j++) begin
      if (mask[j]) begin
        result = {1'b1, LaneSrcWidth'(j)};
      end
    end
    return result;
  endfunction

  function automatic logic [LaneSrcWidth-1:0] count_ones(logic [NumLanes-1:0] mask);
    logic [LaneSrcWidth-1:0] count;
    count = '0;
    for (int unsigned j = 0; j < NumLanes; j++) begin
      count = count + LaneSrcWidth'(mask[j]);
    end
    return count;
  endfunction

  // spacing from ref to later, saturated; the high parts are compared against
  // the later time and the later time less one to avoid a wide subtract
  function automatic logic [pd_pkg::SpacingWidth-1:0] spacing(pd_pkg::pd_itime_t later,
                                                              pd_pkg::pd_itime_t earlier);
    localparam int unsigned LowWidth = pd_pkg::SpacingWidth + 1;
    logic [LowWidth:0] low;
    logic high_same;
    logic high_next;
    low       = {1'b0, later[LowWidth-1:0]} - {1'b0, earlier[LowWidth-1:0]};
    high_same = later[pd_pkg::ITimeWidth-1:LowWidth] == earlier[pd_pkg::ITimeWidth-1:LowWidth];
    high_next = later[pd_pkg::ITimeWidth-1:LowWidth] ==
                earlier[pd_pkg::ITimeWidth-1:LowWidth] + 1'b1;
    if (((high_same && !low[LowWidth]) || (high_next && low[LowWidth])) &&
        !low[LowWidth-1]) begin
      return low[pd_pkg::SpacingWidth-1:0];
    end
    return '1;
  endfunction

  typedef struct packed {
    logic      known;
    logic      stale;
    pd_stamp_t stamp;
  } pd_held_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pd_epoch_t epoch_of(pd_pkg::pd_itime_t itime);
    return itime[StampWidth-1:pd_pkg::SpacingWidth];
  endfunction

  function automatic pd_stamp_t stamp_of(pd_pkg::pd_itime_t itime);
    return itime[StampWidth-1:0];
  endfunction

  // a reference to a lane of the same clock
  function automatic pd_ref_t ref_at(pd_ref_t base, pd_pkg::pd_itime_t itime);
    pd_ref_t result;
    result       = base;
    result.stale = 1'b0;
    result.stamp = stamp_of(itime);
    return result;
  endfunction

  // a reference read from a stored stamp
  function automatic pd_ref_t ref_held(pd_ref_t base, pd_held_t held);
    pd_ref_t result;
    result       = base;
    result.stale = held.stale;
    result.stamp = held.stamp;
    return result;
  endfunction

  function automatic pd_held_t held_of(logic known, pd_ref_t ref_time);
    pd_held_t held;
    held.known = known;
    held.stale = ref_time.stale;
    held.stamp = ref_time.stamp;
    return held;
  endfunction

  function automatic pd_held_t held_at(logic known, pd_pkg::pd_itime_t itime);
    pd_held_t held;
    held.known = known;
    held.stale = 1'b0;
    held.stamp = stamp_of(itime);
    return held;
  endfunction

  // The sweep: when the released time enters a new epoch, stamps two epochs
  // old turn stale. It is applied to the value being stored, so a copied
  // stamp of the horizon is caught in the clock it is written.
  function automatic logic turns_stale(logic sweep, pd_epoch_t epoch, pd_stamp_t stamp);
    return sweep && stamp[StampWidth-1:pd_pkg::SpacingWidth] == pd_epoch_t'(epoch - 2'd2);
  endfunction

  function automatic pd_held_t swept(pd_held_t held, logic sweep, pd_epoch_t epoch);
    pd_held_t result;
    result       = held;
    result.stale = held.stale || turns_stale(sweep, epoch, held.stamp);
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
