module pd_rule_eval #(
  parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
  parameter int unsigned     LoadWindow = pd_chk_pkg::load_window(Cfg, 1'b0)
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  input  pd_pkg::pd_timing_t                              timing_i,
  input  logic [63:0]                                     rule_enable_i,
  input  logic [LoadWindow-1:0]                           load_window_i,
  input  logic [$clog2(LoadWindow)-1:0]                   load_anchor_i,
  input  pd_chk_pkg::pd_load_far_t                        load_far_i,
  input  pd_pkg::pd_ts_t [LoadWindow-1:0]                 stamp_line_i,
  input  pd_chk_pkg::pd_chk_lane_t [pd_pkg::NumLanes-1:0] lanes_i,
  input  pd_chk_pkg::pd_rise_t [Cfg.NumRanks-1:0]         rise_i,
  output pd_chk_pkg::pd_eval_t [pd_pkg::NumLanes-1:0]     eval_o,
  output pd_chk_pkg::pd_rise_eval_t [Cfg.NumRanks-1:0]    rise_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes   = pd_pkg::NumLanes;
  localparam int unsigned Rules   = pd_pkg::NumRules;
  localparam int unsigned SpWidth = pd_pkg::SpacingWidth;
  localparam pd_pkg::pd_ts_t TsMask = Cfg.TsWidth >= 64 ? '1 :
                                      (pd_pkg::pd_ts_t'(1) << Cfg.TsWidth) - 1'b1;

  // The tracker gives the high bound as its depth below REF_POSTPONE and the
  // low bound as its height above minus REF_PULLIN.
  typedef logic signed [CountWidth-1:0] count_t;

  count_t postpone;
  count_t pullin;

  assign postpone = count_t'(timing_i[pd_pkg::T_REF_POSTPONE]);
  assign pullin   = count_t'(timing_i[pd_pkg::T_REF_PULLIN]);

  // Spacing of a reference to the lane. A reference 2^24 CK or more before
  // the lane reads as exactly 2^24 - 1 CK before it, which the specification
  // defines as the kept horizon. The subtraction is split in halves, the
  // upper half formed for both borrows, so that no carry runs the whole
  // stamp.
  localparam int unsigned LowBits  = StampWidth / 2;
  localparam int unsigned HighBits = StampWidth - LowBits;

  function automatic logic [SpWidth-1:0] split_spacing(pd_stamp_t later, pd_stamp_t earlier,
                                                       logic stale);
    logic      [   LowBits:0] low;
    logic      [HighBits-1:0] high;
    logic      [HighBits-1:0] high_borrow;
    pd_stamp_t                age;
    low         = {1'b0, later[LowBits-1:0]} - {1'b0, earlier[LowBits-1:0]};
    high        = later[StampWidth-1:LowBits] - earlier[StampWidth-1:LowBits];
    high_borrow = later[StampWidth-1:LowBits] + ~earlier[StampWidth-1:LowBits];
    age         = {low[LowBits] ? high_borrow : high, low[LowBits-1:0]};
    if (stale || age[StampWidth-1:SpWidth] != '0) begin
      return '1;
    end
    return age[SpWidth-1:0];
  endfunction

  // Whether the spacing is below a limit, decided without the spacing. A
  // limit has RegWidth bits, so the age must be zero above them. Below them
  // the lane's stamp less the reference and the limit is summed in
  // carry-save form, and one carry chain gives its sign. The sum is one less
  // than that difference, and a borrow out of the lower bits moves the
  // threshold down by 2^RegWidth.
  localparam int unsigned DiffWidth = RegWidth + 2;

  function automatic logic spacing_below(pd_stamp_t later, pd_stamp_t earlier, logic stale,
                                         logic [RegWidth-1:0] limit);
    logic                 borrow;
    logic                 upper_zero;
    logic [DiffWidth-1:0] lane_bits;
    logic [DiffWidth-1:0] ref_bits;
    logic [DiffWidth-1:0] limit_bits;
    logic [DiffWidth-1:0] sum;
    logic [DiffWidth-2:0] carry;
    logic [DiffWidth-1:0] total;
    logic                 lower;
    borrow     = later[RegWidth-1:0] < earlier[RegWidth-1:0];
    upper_zero = borrow ?
        later[StampWidth-1:RegWidth] == earlier[StampWidth-1:RegWidth] + 1'b1 :
        later[StampWidth-1:RegWidth] == earlier[StampWidth-1:RegWidth];
    lane_bits  = DiffWidth'(later[RegWidth-1:0]);
    ref_bits   = ~DiffWidth'(earlier[RegWidth-1:0]);
    limit_bits = ~DiffWidth'(limit);
    sum        = lane_bits ^ ref_bits ^ limit_bits;
    carry      = (lane_bits[DiffWidth-2:0] & ref_bits[DiffWidth-2:0]) |
                 (lane_bits[DiffWidth-2:0] & limit_bits[DiffWidth-2:0]) |
                 (ref_bits[DiffWidth-2:0] & limit_bits[DiffWidth-2:0]);
    total      = sum + {carry, 1'b1};
    if (borrow) begin
      lower = total[DiffWidth-1-:2] == 2'b10 && !(&total[DiffWidth-3:0]);
    end else begin
      lower = total[DiffWidth-1] && !(&total);
    end
    return !stale && upper_zero && lower;
  endfunction

  // the two sums of the auto-precharge rule, ahead of the closer's choice
  logic [RegWidth-1:0] rp_after_rd;
  logic [RegWidth-1:0] rp_after_wr;

  assign rp_after_rd = rule_reg(pd_pkg::R_RP_AP, timing_i, pd_pkg::CMD_RD);
  assign rp_after_wr = rule_reg(pd_pkg::R_RP_AP, timing_i, pd_pkg::CMD_WR);

  // Time loads. The newest load at or before a lane is the lowest window bit
  // at or past the lane's index, and its gap comes from the two indices and
  // the lane's phase. Without one in the window it is the newest load that
  // has left it, whose gap adds the lane's distance to the tail. The previous
  // refresh, kept at full width, is compared by index inside the window and
  // by clock outside it.
  localparam int unsigned LoadBack = LoadWindow - 1;

  typedef logic [$clog2(LoadWindow)-1:0] load_index_t;
  typedef logic [LoadWindow-1:0]         load_bits_t;

  pd_load_index_t anchor;

  assign anchor = pd_load_index_t'(load_anchor_i);

  pd_eval_t [Lanes-1:0] eval_d;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      pd_chk_lane_t lane;
      load_index_t lane_index;
      load_index_t newest_index;
      load_index_t prev_index;
      load_bits_t  loads;
      pd_loads_after_t after_prev;
      pd_clock_t   prev_clock;
      load_index_t tail_distance;
      logic [LoadAgeLowWidth:0] far_low;
      pd_load_age_t far_age;
      logic [LaneSrcWidth:0] legal_pick;
      int unsigned full_slot;

      lane      = lanes_i[k];
      eval_d[k] = '0;
      eval_d[k].lane = lane.lane;
      eval_d[k].act  = lane.dec.act;

      // spacing to every reference
      for (int unsigned s = 0; s < NumSlots; s++) begin
        eval_d[k].spacing[s] = split_spacing(stamp_of(lane.lane.itime), lane.slot[s].stamp,
                                             lane.slot[s].stale);
        eval_d[k].cmd[s]     = lane.slot[s].cmd;
        eval_d[k].bg[s]      = lane.slot[s].bg;
        eval_d[k].bank[s]    = lane.slot[s].bank;
      end

      // timing rules
      for (int unsigned r = int'(pd_pkg::R_RFC); r < Rules; r++) begin
        pd_pkg::pd_rule_e rule;
        int unsigned s;
        pd_chk_st_e st;
        logic [RegWidth-1:0] value;
        rule  = pd_pkg::pd_rule_e'(r);
        s     = rule_slot(rule);
        st    = lane.check && rule_enable_i[r] && timing_applies(rule, lane.dec, lane.slot[s].cmd) ?
                lane.slot[s].st : CHK_NONE;
        if (rule == pd_pkg::R_RP_AP) begin
          value = lane.slot[s].cmd == pd_pkg::CMD_WR ? rp_after_wr : rp_after_rd;
        end else begin
          value = rule_reg(rule, timing_i, lane.slot[s].cmd);
        end
        eval_d[k].checked[r] = st == CHK_CHECK;
        eval_d[k].skip[r]    = st == CHK_SKIP;
        eval_d[k].broken[r]  = st == CHK_CHECK &&
                               spacing_below(stamp_of(lane.lane.itime), lane.slot[s].stamp,
                                             lane.slot[s].stale, value);
      end

      // legality rules
      for (int unsigned r = 0; r < NumLegal; r++) begin
        pd_chk_st_e st;
        st = lane.check && rule_enable_i[r] ? lane.legal[r] : CHK_NONE;
        eval_d[k].skip[r]   = st == CHK_SKIP;
        eval_d[k].broken[r] = st == CHK_CHECK;
      end

      // count rules; RAA is judged one stage later
      if (lane.check && rule_enable_i[pd_pkg::R_REF_PULLIN]) begin
        eval_d[k].checked[pd_pkg::R_REF_PULLIN] = lane.pullin == CHK_CHECK;
        eval_d[k].skip[pd_pkg::R_REF_PULLIN]    = lane.pullin == CHK_SKIP;
        eval_d[k].broken[pd_pkg::R_REF_PULLIN]  =
          lane.pullin == CHK_CHECK && $signed(lane.ahead) > postpone + pullin;
      end
      if (lane.check && rule_enable_i[pd_pkg::R_RAA_MMT] && lane.dec.act) begin
        eval_d[k].checked[pd_pkg::R_RAA_MMT] = lane.slot[SlotBank].st == CHK_CHECK;
        eval_d[k].skip[pd_pkg::R_RAA_MMT]    = lane.slot[SlotBank].st == CHK_SKIP;
      end
      eval_d[k].ahead = $signed(lane.ahead) - postpone;

      // reference of the first broken legality rule, else of the count rules. Only the
      // previous refresh of REF_PULLIN is kept at full width; the others are rebuilt
      // from their spacing in the next stage.
      legal_pick = '0;
      for (int r = NumLegal - 1; r >= 0; r--) begin
        if (eval_d[k].broken[r]) begin
          legal_pick = {1'b1, LaneSrcWidth'(r)};
        end
      end
      if (legal_pick[LaneSrcWidth]) begin
        full_slot = rule_slot(pd_pkg::pd_rule_e'(legal_pick[LaneSrcWidth-1:0]));
      end else if (lane.dec.act) begin
        full_slot = SlotBank;
      end else begin
        full_slot = SlotClose;
      end
      eval_d[k].full_wide    = !legal_pick[LaneSrcWidth] && !lane.dec.act;
      eval_d[k].full_itime   = lane.prev_itime;
      eval_d[k].full_cmd     = lane.slot[full_slot].cmd;
      eval_d[k].full_bg      = lane.slot[full_slot].bg;
      eval_d[k].full_bank    = lane.slot[full_slot].bank;
      eval_d[k].full_spacing = eval_d[k].spacing[full_slot];

      // time base and loads
      eval_d[k].offset         = (lane.lane.ts - lane.lane.itime) & TsMask;
      eval_d[k].itime_high_dec = lane.lane.itime[pd_pkg::ITimeWidth-1:SpWidth] - 1'b1;
      eval_d[k].ts_high_dec    = lane.lane.ts[pd_pkg::TsMaxWidth-1:SpWidth] - 1'b1;
      lane_index   = load_index_t'(window_index(anchor, clock_of(lane.lane.itime)));
      loads        = load_window_i & load_bits_t'(loads_from(pd_load_index_t'(lane_index)));
      newest_index = load_index_t'(first_load(pd_load_bits_t'(loads)));
      eval_d[k].load_valid = |loads || load_far_i.old_valid;
      tail_distance = load_index_t'(LoadBack) - lane_index;
      far_low       = {1'b0, load_far_i.old_age[LoadAgeLowWidth-1:0]} +
                      (LoadAgeLowWidth + 1)'(tail_distance);
      far_age       = {far_low[LoadAgeLowWidth] ? load_far_i.old_age_next
                                                : load_far_i.old_age[LoadAgeWidth-1:LoadAgeLowWidth],
                       far_low[LoadAgeLowWidth-1:0]};
      if (|loads) begin
        eval_d[k].load_gap = SpWidth'({load_index_t'(newest_index - lane_index),
                                       lane.lane.itime[PhaseWidth-1:0]});
      end else if (far_age[LoadAgeWidth-1]) begin
        eval_d[k].load_gap = '1;
      end else begin
        eval_d[k].load_gap = {far_age[LoadAgeWidth-2:0], lane.lane.itime[PhaseWidth-1:0]};
      end
      prev_clock = clock_of(lane.prev_itime);
      prev_index = load_index_t'(window_index(anchor, prev_clock));
      after_prev = loads_after(prev_clock, pd_load_index_t'(prev_index), load_far_i);
      eval_d[k].load_wide = |(loads & load_bits_t'(after_prev.after)) || after_prev.kept;
    end
  end

  // Every rise of the clock, for counts and margins. A rise is stamped as a
  // command sampled at its CK would be, from the stamp of its clock in the
  // window. Until the first load the window does not count clocks, and the
  // offset is still zero.
  pd_rise_eval_t [Cfg.NumRanks-1:0] rise_d;
  logic                             loads_seen;

  assign loads_seen = |load_window_i || load_far_i.old_valid;

  always_comb begin
    for (int unsigned r = 0; r < Cfg.NumRanks; r++) begin
      count_t         debt;
      load_index_t    rise_index;
      pd_pkg::pd_ts_t stamp;
      debt             = $signed(rise_i[r].debt) - pullin;
      rise_d[r].valid  = rise_i[r].valid && rule_enable_i[pd_pkg::R_REF_POSTPONE];
      rise_d[r].broken = rise_d[r].valid && debt == postpone + count_t'(1);
      rise_d[r].debt   = debt;
      rise_d[r].itime  = rise_i[r].itime;
      rise_index       = load_index_t'(window_index(anchor, clock_of(rise_i[r].itime)));
      stamp            = '0;
      for (int unsigned j = 0; j < LoadWindow; j++) begin
        if (rise_index == load_index_t'(j)) begin
          stamp = stamp_line_i[j];
        end
      end
      if (!loads_seen) begin
        stamp = {rise_i[r].itime[pd_pkg::ITimeWidth-1:PhaseWidth], PhaseWidth'(0)};
      end
      rise_d[r].ts = (stamp + pd_pkg::pd_ts_t'(rise_i[r].itime[PhaseWidth-1:0])) & TsMask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_o <= '0;
      rise_o <= '0;
    end else begin
      eval_o <= eval_d;
      rise_o <= rise_d;
    end
  end

`ifndef SYNTHESIS
  // every lane lies in the window of loads once a load has arrived, and its
  // previous refresh is placed in the window or before it as on the whole count
  for (genvar k = 0; k < Lanes; k++) begin : g_lane_window
    ap_lane_in_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_i[k].lane.valid && (|load_window_i || load_far_i.old_valid) |->
        in_window(clock_of(lanes_i[k].lane.itime), load_far_i.tail, LoadWindow));
    ap_prev_past_tail: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_i[k].lane.valid && (|load_window_i || load_far_i.old_valid) |->
        past_tail(clock_of(lanes_i[k].prev_itime), load_far_i) ==
        in_window(clock_of(lanes_i[k].prev_itime), load_far_i.tail, LoadWindow));
  end
`endif

endmodule
