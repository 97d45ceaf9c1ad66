module pd_margin_lanes #(
  parameter pd_pkg::pd_cfg_t Cfg   = pd_pkg::PdDefaultCfg,
  parameter int unsigned     Subch = 0
) (
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  input  pd_pkg::pd_timing_t                                      timing_i,
  input  logic [63:0]                                             margin_mask_i,
  input  pd_chk_pkg::pd_eval_t [pd_pkg::NumLanes-1:0]             eval_i,
  input  logic [pd_pkg::NumLanes-1:0][pd_chk_pkg::CountWidth-1:0] raa_count_i,
  input  pd_chk_pkg::pd_rise_eval_t [Cfg.NumRanks-1:0]            rise_i,
  output pd_chk_pkg::pd_mcand_t [pd_pkg::NumRules-1:0]            rule_min_o,
  output pd_chk_pkg::pd_mcand_t                                   sample_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes    = pd_pkg::NumLanes;
  localparam int unsigned Rules    = pd_pkg::NumRules;
  localparam int unsigned Ranks    = Cfg.NumRanks;
  // per lane: one pair per reference slot, then RAA and pull-in
  localparam int unsigned Pairs    = NumSlots + 2;
  localparam int unsigned PairRaa  = NumSlots;
  localparam int unsigned PairPull = NumSlots + 1;
  // lanes, then the rise that wins the rule minimum, then the one that wins the sample
  localparam int unsigned Sources  = 2 ** LaneSrcWidth;
  localparam int unsigned SrcMin   = Lanes;
  localparam int unsigned SrcSamp  = Lanes + 1;
  localparam int unsigned Groups   = 4;
  localparam int unsigned PerGroup = 8;

  typedef logic signed [MarginWidth-1:0] margin_t;

  typedef struct packed {
    logic                    valid;
    margin_t                 margin;
    logic [5:0]              rule;
    pd_pkg::pd_rank_t        rank;
    pd_pkg::pd_bg_t          bg;
    pd_pkg::pd_bank_t        bank;
    logic [LaneSrcWidth-1:0] source;
  } pair_t;

  // Keys order pairs as plain unsigned numbers: invalid last, then by signed
  // margin, then by tag for the sample, then by source, which is time order.
  function automatic logic [MarginWidth:0] margin_key(logic valid, margin_t margin);
    return {!valid, !margin[MarginWidth-1], margin[MarginWidth-2:0]};
  endfunction

  function automatic pair_t first_by_time(pair_t a, pair_t b);
    return {margin_key(a.valid, a.margin), a.source} <= {margin_key(b.valid, b.margin), b.source} ? a : b;
  endfunction

  function automatic pair_t first_by_tag(pair_t a, pair_t b);
    return {margin_key(a.valid, a.margin), a.rule, a.rank, a.bg, a.bank, a.source} <=
           {margin_key(b.valid, b.margin), b.rule, b.rank, b.bg, b.bank, b.source} ? a : b;
  endfunction

  // the two sums of the auto-precharge rule, ahead of the closer's choice
  logic [RegWidth-1:0] rp_after_rd;
  logic [RegWidth-1:0] rp_after_wr;

  assign rp_after_rd = rule_reg(pd_pkg::R_RP_AP, timing_i, pd_pkg::CMD_RD);
  assign rp_after_wr = rule_reg(pd_pkg::R_RP_AP, timing_i, pd_pkg::CMD_WR);

  // checked pairs of each lane
  pair_t [Lanes-1:0][Pairs-1:0] pair_d;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      for (int unsigned s = 0; s < Pairs; s++) begin
        pair_d[k][s]        = '0;
        pair_d[k][s].rank   = eval_i[k].lane.rank;
        pair_d[k][s].source = LaneSrcWidth'(k);
        if (s < NumSlots) begin
          pair_d[k][s].bg   = eval_i[k].bg[s];
          pair_d[k][s].bank = eval_i[k].bank[s];
        end
      end
      // the one timing rule of each slot for this command
      for (int unsigned r = int'(pd_pkg::R_RFC); r < Rules; r++) begin
        pd_pkg::pd_rule_e rule;
        int unsigned s;
        logic [RegWidth-1:0] limit;
        rule = pd_pkg::pd_rule_e'(r);
        s    = rule_slot(rule);
        if (rule == pd_pkg::R_RP_AP) begin
          limit = eval_i[k].cmd[s] == pd_pkg::CMD_WR ? rp_after_wr : rp_after_rd;
        end else begin
          limit = rule_reg(rule, timing_i, eval_i[k].cmd[s]);
        end
        // at most one checked timing rule uses a slot for any one command
        if (eval_i[k].checked[r]) begin
          pair_d[k][s].valid  = 1'b1;
          pair_d[k][s].rule   = 6'(r);
          pair_d[k][s].margin = margin_t'(eval_i[k].spacing[s]) - margin_t'(limit);
        end
      end
      pair_d[k][PairRaa].bg      = eval_i[k].bg[SlotBank];
      pair_d[k][PairRaa].bank    = eval_i[k].bank[SlotBank];
      pair_d[k][PairPull].bg     = eval_i[k].bg[SlotClose];
      pair_d[k][PairPull].bank   = eval_i[k].bank[SlotClose];
      pair_d[k][PairRaa].valid   = eval_i[k].checked[pd_pkg::R_RAA_MMT];
      pair_d[k][PairRaa].rule    = 6'(pd_pkg::R_RAA_MMT);
      pair_d[k][PairRaa].margin  = margin_t'(timing_i[pd_pkg::T_RAAMMT]) -
                                   margin_t'(raa_count_i[k]);
      pair_d[k][PairPull].valid  = eval_i[k].checked[pd_pkg::R_REF_PULLIN];
      pair_d[k][PairPull].rule   = 6'(pd_pkg::R_REF_PULLIN);
      pair_d[k][PairPull].margin = margin_t'(timing_i[pd_pkg::T_REF_PULLIN]) -
                                   margin_t'(eval_i[k].ahead);
    end
  end

  // Postponement pairs: several ranks can rise in one clock. The rule minimum
  // takes the earliest deadline on a tie, the sample the smallest tag.
  pair_t             rise_min_d;
  pair_t             rise_samp_d;
  pd_pkg::pd_itime_t rise_min_itime;
  pd_pkg::pd_ts_t    rise_min_ts;
  pd_pkg::pd_itime_t rise_samp_itime;
  pd_pkg::pd_ts_t    rise_samp_ts;

  always_comb begin
    rise_min_d      = '0;
    rise_samp_d     = '0;
    rise_min_itime  = '0;
    rise_min_ts     = '0;
    rise_samp_itime = '0;
    rise_samp_ts    = '0;
    for (int unsigned q = 0; q < Ranks; q++) begin
      pair_t pair;
      pair.valid  = rise_i[q].valid;
      pair.margin = margin_t'(timing_i[pd_pkg::T_REF_POSTPONE]) - margin_t'(rise_i[q].debt);
      pair.rule   = 6'(pd_pkg::R_REF_POSTPONE);
      pair.rank   = pd_pkg::pd_rank_t'(q);
      pair.bg     = '0;
      pair.bank   = '0;
      pair.source = LaneSrcWidth'(SrcMin);
      if (pair.valid && (!rise_min_d.valid || pair.margin < rise_min_d.margin ||
                         (pair.margin == rise_min_d.margin && rise_i[q].itime < rise_min_itime))) begin
        rise_min_d     = pair;
        rise_min_itime = rise_i[q].itime;
        rise_min_ts    = rise_i[q].ts;
      end
      pair.source = LaneSrcWidth'(SrcSamp);
      if (pair.valid && (!rise_samp_d.valid || pair.margin < rise_samp_d.margin)) begin
        rise_samp_d     = pair;
        rise_samp_itime = rise_i[q].itime;
        rise_samp_ts    = rise_i[q].ts;
      end
    end
  end

  // stage 1: the pairs
  pair_t [Lanes-1:0][Pairs-1:0]         pair_q;
  pair_t                                rise_min_q;
  pair_t                                rise_samp_q;
  pd_pkg::pd_itime_t [Sources-1:0]      itime_q;
  pd_pkg::pd_ts_t [Sources-1:0]         ts_q;
  logic [63:0]                          mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q      <= '0;
      rise_min_q  <= '0;
      rise_samp_q <= '0;
      itime_q     <= '0;
      ts_q        <= '0;
      mask_q      <= '0;
    end else begin
      pair_q      <= pair_d;
      rise_min_q  <= rise_min_d;
      rise_samp_q <= rise_samp_d;
      mask_q      <= margin_mask_i;
      for (int unsigned k = 0; k < Lanes; k++) begin
        itime_q[k] <= eval_i[k].lane.itime;
        ts_q[k]    <= eval_i[k].lane.ts;
      end
      itime_q[SrcMin]  <= rise_min_itime;
      ts_q[SrcMin]     <= rise_min_ts;
      itime_q[SrcSamp] <= rise_samp_itime;
      ts_q[SrcSamp]    <= rise_samp_ts;
    end
  end

  // stage 2: the smallest pair of each rule over the lanes, and the sample's
  // smallest pair of each group of slots
  pair_t [Rules-1:0]                    rule_best_d;
  pair_t [Lanes:0][Groups-1:0]          group_best_d;

  always_comb begin
    for (int unsigned r = 0; r < Rules; r++) begin
      pair_t [7:0] level;
      int unsigned s;
      s = r == int'(pd_pkg::R_RAA_MMT) ? PairRaa :
          r == int'(pd_pkg::R_REF_PULLIN) ? PairPull : rule_slot(pd_pkg::pd_rule_e'(r));
      level = '0;
      for (int unsigned k = 0; k < Lanes; k++) begin
        level[k] = pair_q[k][s];
        level[k].valid = pair_q[k][s].valid && int'(pair_q[k][s].rule) == r;
      end
      if (r == int'(pd_pkg::R_REF_POSTPONE)) begin
        level[Lanes] = rise_min_q;
      end
      for (int unsigned width = 8; width > 1; width = width / 2) begin
        for (int unsigned i = 0; i < width / 2; i++) begin
          level[i] = first_by_time(level[2*i], level[2*i+1]);
        end
      end
      rule_best_d[r] = level[0];
    end

    for (int unsigned k = 0; k <= Lanes; k++) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        pair_t [PerGroup-1:0] level;
        level = '0;
        for (int unsigned i = 0; i < PerGroup; i++) begin
          if (k < Lanes && g * PerGroup + i < Pairs) begin
            level[i] = pair_q[k][g*PerGroup+i];
          end else if (k == Lanes && g == 0 && i == 0) begin
            level[i] = rise_samp_q;
          end
          level[i].valid = level[i].valid && mask_q[level[i].rule];
        end
        for (int unsigned width = PerGroup; width > 1; width = width / 2) begin
          for (int unsigned i = 0; i < width / 2; i++) begin
            level[i] = first_by_tag(level[2*i], level[2*i+1]);
          end
        end
        group_best_d[k][g] = level[0];
      end
    end
  end

  pair_t [Rules-1:0]                    rule_best_q;
  pair_t [Lanes:0][Groups-1:0]          group_best_q;
  pd_pkg::pd_itime_t [Sources-1:0]      itime_q2;
  pd_pkg::pd_ts_t [Sources-1:0]         ts_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_best_q  <= '0;
      group_best_q <= '0;
      itime_q2     <= '0;
      ts_q2        <= '0;
    end else begin
      rule_best_q  <= rule_best_d;
      group_best_q <= group_best_d;
      itime_q2     <= itime_q;
      ts_q2        <= ts_q;
    end
  end

  function automatic pd_mcand_t candidate(pair_t pair, pd_pkg::pd_itime_t [Sources-1:0] itimes,
                                          pd_pkg::pd_ts_t [Sources-1:0] stamps);
    pd_mcand_t result;
    result        = '0;
    result.valid  = pair.valid;
    result.margin = pair.margin;
    result.rule   = pd_pkg::pd_rule_e'(pair.rule);
    result.subch  = pd_pkg::pd_subch_t'(Subch);
    result.rank   = pair.rank;
    result.bg     = pair.bg;
    result.bank   = pair.bank;
    result.itime  = itimes[pair.source];
    result.ts     = stamps[pair.source];
    return result;
  endfunction

  // stage 3: rule minima out; the sample over the groups of each lane
  pair_t [7:0] lane_best_d;

  always_comb begin
    for (int unsigned k = 0; k < 8; k++) begin
      pair_t [Groups-1:0] level;
      level = k <= Lanes ? group_best_q[k] : '0;
      for (int unsigned width = Groups; width > 1; width = width / 2) begin
        for (int unsigned i = 0; i < width / 2; i++) begin
          level[i] = first_by_tag(level[2*i], level[2*i+1]);
        end
      end
      lane_best_d[k] = level[0];
    end
  end

  pair_t [7:0]                     lane_best_q;
  pd_pkg::pd_itime_t [Sources-1:0] itime_q3;
  pd_pkg::pd_ts_t [Sources-1:0]    ts_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_min_o  <= '0;
      lane_best_q <= '0;
      itime_q3    <= '0;
      ts_q3       <= '0;
    end else begin
      for (int unsigned r = 0; r < Rules; r++) begin
        rule_min_o[r] <= candidate(rule_best_q[r], itime_q2, ts_q2);
      end
      lane_best_q <= lane_best_d;
      itime_q3    <= itime_q2;
      ts_q3       <= ts_q2;
    end
  end

  // stage 4: the sample over the lanes
  pd_mcand_t sample_d;

  always_comb begin
    pair_t [7:0] level;
    level = lane_best_q;
    for (int unsigned width = 8; width > 1; width = width / 2) begin
      for (int unsigned i = 0; i < width / 2; i++) begin
        level[i] = first_by_tag(level[2*i], level[2*i+1]);
      end
    end
    sample_d = candidate(level[0], itime_q3, ts_q3);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_o <= '0;
    end else begin
      sample_o <= sample_d;
    end
  end

endmodule
