module pd_timing_checker #(
  parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
  parameter int unsigned     Subch      = 0,
  parameter int unsigned     LoadWindow = pd_chk_pkg::load_window(Cfg, 1'b0)
) (
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  input  pd_pkg::pd_timing_t                                      timing_i,
  input  pd_pkg::pd_timing_t                                      judged_timing_i,
  input  logic [63:0]                                             rule_enable_i,
  input  logic [63:0]                                             margin_mask_i,
  input  logic [LoadWindow-1:0]                                   load_window_i,
  input  logic [$clog2(LoadWindow)-1:0]                           load_anchor_i,
  input  pd_chk_pkg::pd_load_far_t                                load_far_i,
  input  pd_pkg::pd_ts_t [LoadWindow-1:0]                         stamp_line_i,
  input  pd_chk_pkg::pd_chk_lane_t [pd_pkg::NumLanes-1:0]         lanes_i,
  input  pd_chk_pkg::pd_rise_t [Cfg.NumRanks-1:0]                 rise_i,
  input  pd_pkg::pd_itime_t                                       wm_i,
  input  pd_pkg::pd_drop_t                                        drop_i,
  input  pd_pkg::pd_itime_t                                       released_i,
  input  logic [pd_pkg::NumLanes-1:0]                             raa_over_i,
  input  logic [pd_pkg::NumLanes-1:0][pd_chk_pkg::CountWidth-1:0] raa_count_i,
  output pd_pkg::pd_lanes_t                                       lanes_o,
  output pd_pkg::pd_drop_t                                        drop_o,
  output pd_pkg::pd_itime_t                                       released_o,
  output pd_pkg::pd_viol_t [pd_pkg::NumLanes:0]                   viol_o,
  output pd_pkg::pd_itime_t                                       viol_wm_o,
  output logic [pd_pkg::NumLanes:0][pd_pkg::NumRules-1:0]         broken_o,
  output logic [4:0]                                              postpone_count_o,
  output logic [8:0]                                              skipped_o,
  output pd_chk_pkg::pd_mcand_t [pd_pkg::NumRules-1:0]            rule_min_o,
  output pd_chk_pkg::pd_mcand_t                                   sample_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes   = pd_pkg::NumLanes;
  localparam int unsigned Ranks   = Cfg.NumRanks;
  localparam int unsigned Events  = Lanes + 1;
  localparam int unsigned Cands   = Lanes + Ranks;
  localparam int unsigned Carry   = Ranks;
  localparam int unsigned CarryWidth  = $clog2(Carry + 1);
  localparam int unsigned StreamWidth = $clog2(Events + Carry + 1);
  localparam int unsigned Rules   = pd_pkg::NumRules;
  localparam int unsigned SpWidth = pd_pkg::SpacingWidth;
  localparam pd_pkg::pd_ts_t TsMask = Cfg.TsWidth >= 64 ? '1 :
                                      (pd_pkg::pd_ts_t'(1) << Cfg.TsWidth) - 1'b1;

  typedef logic signed [MarginWidth-1:0] margin_t;

  // rule evaluation
  pd_eval_t [Lanes-1:0] eval;
  pd_rise_eval_t [Cfg.NumRanks-1:0] rise;
  pd_pkg::pd_itime_t    wm_q;
  pd_pkg::pd_drop_t     drop_q;
  pd_pkg::pd_itime_t    released_q;

  pd_rule_eval #(
    .Cfg       (Cfg),
    .LoadWindow(LoadWindow)
  ) u_rule_eval (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .timing_i     (timing_i),
    .rule_enable_i(rule_enable_i),
    .load_window_i(load_window_i),
    .load_anchor_i(load_anchor_i),
    .load_far_i   (load_far_i),
    .stamp_line_i (stamp_line_i),
    .lanes_i      (lanes_i),
    .rise_i       (rise_i),
    .eval_o       (eval),
    .rise_o       (rise)
  );

  // Postponement reference: the rank's last refresh up to the rise. A REFsb
  // whose pull-in check is made completes a set, because a set is known only
  // after a REFab, which also starts the debt.
  pd_pkg::pd_itime_t [Ranks-1:0] last_itime_q;
  pd_pkg::pd_cmd_e [Ranks-1:0]   last_cmd_q;
  pd_pkg::pd_itime_t [Ranks-1:0] last_itime_d;
  pd_pkg::pd_cmd_e [Ranks-1:0]   last_cmd_d;
  pd_pkg::pd_itime_t [Ranks-1:0] ref_itime_d;
  pd_pkg::pd_cmd_e [Ranks-1:0]   ref_cmd_d;
  logic [Ranks-1:0]              ref_straddle_d;
  pd_pkg::pd_itime_t [Ranks-1:0] ref_itime_q;
  pd_pkg::pd_cmd_e [Ranks-1:0]   ref_cmd_q;
  logic [Ranks-1:0]              ref_straddle_q;

  // A load straddles the report when it lies after the reference's clock and at
  // or before the rise's, in the window, or when the newest load that has left
  // the window follows the reference. The window bits after each candidate
  // reference are formed ahead of the choice: a lane by its index, since the
  // lanes lie in the window, and the stored refresh also by its whole clock.
  typedef logic [$clog2(LoadWindow)-1:0] load_index_t;
  typedef logic [LoadWindow-1:0]         load_bits_t;

  pd_load_index_t anchor;

  assign anchor = pd_load_index_t'(load_anchor_i);

  load_bits_t [Lanes-1:0] after_lane;
  load_bits_t [Ranks-1:0] after_last;
  logic [Ranks-1:0]       far_last;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      load_index_t lane_index;
      lane_index    = load_index_t'(window_index(anchor, clock_of(lanes_i[k].lane.itime)));
      after_lane[k] = ~load_bits_t'(loads_from(pd_load_index_t'(lane_index)));
    end
    for (int unsigned r = 0; r < Ranks; r++) begin
      load_index_t     last_index;
      pd_clock_t       last_clock;
      pd_loads_after_t loads;
      last_clock    = clock_of(last_itime_q[r]);
      last_index    = load_index_t'(window_index(anchor, last_clock));
      loads         = loads_after(last_clock, pd_load_index_t'(last_index), load_far_i);
      after_last[r] = load_bits_t'(loads.after);
      far_last[r]   = loads.kept;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      load_index_t rise_index;
      load_bits_t  after_ref;
      logic        far_ref;
      last_itime_d[r] = last_itime_q[r];
      last_cmd_d[r]   = last_cmd_q[r];
      ref_itime_d[r]  = last_itime_q[r];
      ref_cmd_d[r]    = last_cmd_q[r];
      after_ref       = after_last[r];
      far_ref         = far_last[r];
      for (int unsigned k = 0; k < Lanes; k++) begin
        logic refresh;
        refresh = lanes_i[k].dec.valid && int'(lanes_i[k].lane.rank) == int'(r) &&
                  (lanes_i[k].dec.refab || (lanes_i[k].dec.refsb && lanes_i[k].pullin == CHK_CHECK));
        if (refresh) begin
          last_itime_d[r] = lanes_i[k].lane.itime;
          last_cmd_d[r]   = lanes_i[k].lane.cmd;
          if (!after_near(OrderWidth'(lanes_i[k].lane.itime), OrderWidth'(rise_i[r].itime))) begin
            ref_itime_d[r] = lanes_i[k].lane.itime;
            ref_cmd_d[r]   = lanes_i[k].lane.cmd;
            after_ref      = after_lane[k];
            far_ref        = 1'b0;
          end
        end
      end
      rise_index = load_index_t'(window_index(anchor, clock_of(rise_i[r].itime)));
      ref_straddle_d[r] =
          |(load_window_i & load_bits_t'(loads_from(pd_load_index_t'(rise_index))) & after_ref) ||
          far_ref;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_itime_q   <= '0;
      last_cmd_q     <= '{default: pd_pkg::CMD_NONE};
      ref_itime_q    <= '0;
      ref_cmd_q      <= '{default: pd_pkg::CMD_NONE};
      ref_straddle_q <= '0;
    end else begin
      last_itime_q   <= last_itime_d;
      last_cmd_q     <= last_cmd_d;
      ref_itime_q    <= ref_itime_d;
      ref_cmd_q      <= ref_cmd_d;
      ref_straddle_q <= ref_straddle_d;
    end
  end

  // earlier part of a time: the high part drops by one when the low part borrows
  function automatic logic [63:0] minus_spacing(logic [63:0] later, logic [HighWidth-1:0] high_dec,
                                                logic [SpWidth-1:0] value);
    logic [SpWidth:0] low;
    low = {1'b0, later[SpWidth-1:0]} - {1'b0, value};
    return {low[SpWidth] ? high_dec : later[63:SpWidth], low[SpWidth-1:0]};
  endfunction

  // Sum of a time and an offset, in halves, the upper half formed for both
  // carries, so that no carry runs the whole timestamp. a - ~b is a + b + 1.
  localparam int unsigned HalfWidth = pd_pkg::TsMaxWidth / 2;

  function automatic pd_pkg::pd_ts_t split_sum(pd_pkg::pd_ts_t a, pd_pkg::pd_ts_t b);
    logic [HalfWidth:0]   low;
    logic [HalfWidth-1:0] high;
    logic [HalfWidth-1:0] high_carry;
    low        = {1'b0, a[HalfWidth-1:0]} + {1'b0, b[HalfWidth-1:0]};
    high       = a[pd_pkg::TsMaxWidth-1:HalfWidth] + b[pd_pkg::TsMaxWidth-1:HalfWidth];
    high_carry = a[pd_pkg::TsMaxWidth-1:HalfWidth] - ~b[pd_pkg::TsMaxWidth-1:HalfWidth];
    return {low[HalfWidth] ? high_carry : high, low[HalfWidth-1:0]};
  endfunction

  function automatic logic [SpWidth-1:0] saturate_count(logic [CountWidth-1:0] count);
    return SpWidth'(count);
  endfunction

  // The events of a clock and the carried ones lie within a few clocks of each
  // other, so the order compare is narrow.
  function automatic logic after_near(logic [OrderWidth-1:0] a, logic [OrderWidth-1:0] b);
    logic [OrderWidth-1:0] diff;
    diff = a - b;
    return !diff[OrderWidth-1] && diff != '0;
  endfunction

  // the two sums of the auto-precharge rule, ahead of the winner's choice
  logic [RegWidth-1:0] rp_after_rd;
  logic [RegWidth-1:0] rp_after_wr;

  assign rp_after_rd = rule_reg(pd_pkg::R_RP_AP, judged_timing_i, pd_pkg::CMD_RD);
  assign rp_after_wr = rule_reg(pd_pkg::R_RP_AP, judged_timing_i, pd_pkg::CMD_WR);

  // broken rules, winner and event
  logic [Lanes:0][Rules-1:0] broken;
  pd_pkg::pd_viol_t [Lanes-1:0] viol_d;
  pd_pkg::pd_viol_t [Ranks-1:0] post_viol;

  always_comb begin
    broken       = '0;
    viol_d       = '0;
    for (int unsigned k = 0; k < Lanes; k++) begin
      logic [LaneSrcWidth+3:0] pick;
      logic full;
      pd_pkg::pd_rule_e winner;
      int unsigned slot;
      logic [SpWidth-1:0] gap;
      logic [RegWidth-1:0] value;
      gap = '0;

      broken[k] = eval[k].broken;
      broken[k][pd_pkg::R_RAA_MMT] = eval[k].checked[pd_pkg::R_RAA_MMT] && raa_over_i[k];

      pick = '0;
      for (int r = Rules - 1; r >= 0; r--) begin
        if (broken[k][r]) begin
          pick = {1'b1, 6'(r)};
        end
      end
      winner = pd_pkg::pd_rule_e'(pick[5:0]);
      full   = winner <= pd_pkg::R_RAA_MMT;
      slot   = rule_slot(winner);
      if (winner == pd_pkg::R_RP_AP) begin
        value = eval[k].cmd[slot] == pd_pkg::CMD_WR ? rp_after_wr : rp_after_rd;
      end else begin
        value = rule_reg(winner, judged_timing_i, eval[k].cmd[slot]);
      end

      viol_d[k]              = '0;
      viol_d[k].valid        = pick[6];
      viol_d[k].rule         = winner;
      viol_d[k].others       = 64'(broken[k]) & ~(64'd1 << pick[5:0]);
      viol_d[k].subch        = pd_pkg::pd_subch_t'(Subch);
      viol_d[k].rank         = eval[k].lane.rank;
      viol_d[k].second_cmd   = eval[k].lane.cmd;
      viol_d[k].second_itime = eval[k].lane.itime;
      viol_d[k].second_ts    = eval[k].lane.ts;
      if (full) begin
        viol_d[k].bg          = eval[k].full_bg;
        viol_d[k].bank        = eval[k].full_bank;
        viol_d[k].first_cmd   = eval[k].full_cmd;
        if (eval[k].full_wide) begin
          viol_d[k].first_itime = eval[k].full_itime;
          viol_d[k].first_ts    = split_sum(eval[k].full_itime, eval[k].offset) & TsMask;
          viol_d[k].straddle    = eval[k].load_wide;
        end else begin
          viol_d[k].first_itime = minus_spacing(eval[k].lane.itime, eval[k].itime_high_dec,
                                                eval[k].full_spacing);
          viol_d[k].first_ts    = minus_spacing(eval[k].lane.ts, eval[k].ts_high_dec,
                                                eval[k].full_spacing) & TsMask;
          viol_d[k].straddle    = eval[k].load_valid && eval[k].load_gap < eval[k].full_spacing;
        end
        if (winner == pd_pkg::R_RAA_MMT) begin
          viol_d[k].measured   = saturate_count(raa_count_i[k]);
          viol_d[k].programmed = SpWidth'(judged_timing_i[pd_pkg::T_RAAMMT]);
        end else if (winner == pd_pkg::R_REF_PULLIN) begin
          viol_d[k].measured   = saturate_count(eval[k].ahead);
          viol_d[k].programmed = SpWidth'(judged_timing_i[pd_pkg::T_REF_PULLIN]);
        end else begin
          viol_d[k].measured   = eval[k].full_spacing;
          viol_d[k].programmed = '0;
        end
      end else begin
        viol_d[k].bg          = eval[k].bg[slot];
        viol_d[k].bank        = eval[k].bank[slot];
        viol_d[k].first_cmd   = eval[k].cmd[slot];
        viol_d[k].first_itime = minus_spacing(eval[k].lane.itime, eval[k].itime_high_dec,
                                              eval[k].spacing[slot]);
        viol_d[k].first_ts    = minus_spacing(eval[k].lane.ts, eval[k].ts_high_dec,
                                              eval[k].spacing[slot]) & TsMask;
        gap                   = eval[k].load_gap;
        viol_d[k].straddle    = eval[k].load_valid && gap < eval[k].spacing[slot];
        viol_d[k].measured    = eval[k].spacing[slot];
        viol_d[k].programmed  = SpWidth'(value);
      end

    end

    // postponement, one event per rank
    broken[Lanes] = '0;
    for (int unsigned r = 0; r < Ranks; r++) begin
      broken[Lanes][pd_pkg::R_REF_POSTPONE] = broken[Lanes][pd_pkg::R_REF_POSTPONE] || rise[r].broken;
      post_viol[r]              = '0;
      post_viol[r].valid        = rise[r].broken;
      post_viol[r].rule         = pd_pkg::R_REF_POSTPONE;
      post_viol[r].subch        = pd_pkg::pd_subch_t'(Subch);
      post_viol[r].rank         = pd_pkg::pd_rank_t'(r);
      post_viol[r].first_cmd    = ref_cmd_q[r];
      post_viol[r].second_cmd   = pd_pkg::CMD_NONE;
      post_viol[r].first_itime  = ref_itime_q[r];
      post_viol[r].second_itime = rise[r].itime;
      post_viol[r].first_ts     = (ref_itime_q[r] + rise[r].ts - rise[r].itime) & TsMask;
      post_viol[r].second_ts    = rise[r].ts;
      post_viol[r].straddle     = ref_straddle_q[r];
      post_viol[r].measured     = saturate_count(rise[r].debt);
      post_viol[r].programmed   = SpWidth'(judged_timing_i[pd_pkg::T_REF_POSTPONE]);
    end
  end

  // every debt rise of the clock is counted and gives a margin, even when its
  // report waits for the time-driven slot
  logic [4:0] postpone_count_d;

  always_comb begin
    postpone_count_d = '0;
    for (int unsigned r = 0; r < Cfg.NumRanks; r++) begin
      postpone_count_d = postpone_count_d + 5'(rise[r].broken);
    end
  end

  // skipped checks
  logic [8:0] skipped_d;

  always_comb begin
    skipped_d = '0;
    for (int unsigned k = 0; k < Lanes; k++) begin
      for (int unsigned r = 0; r < Rules; r++) begin
        skipped_d = skipped_d + 9'(eval[k].skip[r]);
      end
    end
  end

  // Events in time order. The lanes are already in order and a rise falls
  // after the lanes up to its time, a refresh at the rise time included. A
  // clock with more events than outputs passes the latest ones to the next
  // clock, ahead of that clock's own, and holds the watermark below them.
  pd_pkg::pd_viol_t [Cands-1:0]          cand;
  logic [Cands-1:0][OrderWidth-1:0]      key;
  logic [Cands-1:0][Cands-1:0]           precedes;
  pd_pkg::pd_viol_t [Carry-1:0]          carry_q;
  logic [CarryWidth-1:0]                 carry_count_q;
  pd_pkg::pd_viol_t [Events+Carry-1:0]   stream;
  logic [StreamWidth-1:0]                stream_count;

  always_comb begin
    for (int unsigned c = 0; c < Cands; c++) begin
      cand[c] = c < Lanes ? viol_d[c] : post_viol[c-Lanes];
      key[c]  = OrderWidth'(cand[c].second_itime);
    end
    for (int unsigned a = 0; a < Cands; a++) begin
      for (int unsigned b = 0; b < Cands; b++) begin
        if (a < Lanes && b < Lanes) begin
          precedes[a][b] = a < b;
        end else if (a < Lanes) begin
          precedes[a][b] = !after_near(key[a], key[b]);
        end else if (b < Lanes) begin
          precedes[a][b] = after_near(key[b], key[a]);
        end else begin
          precedes[a][b] = after_near(key[b], key[a]) || (key[a] == key[b] && a < b);
        end
      end
    end

    stream       = '0;
    stream_count = StreamWidth'(carry_count_q);
    for (int unsigned m = 0; m < Carry; m++) begin
      if (m < int'(carry_count_q)) begin
        stream[m] = carry_q[m];
      end
    end
    for (int unsigned c = 0; c < Cands; c++) begin
      logic [StreamWidth-1:0] place;
      place = StreamWidth'(carry_count_q);
      for (int unsigned d = 0; d < Cands; d++) begin
        if (d != c && cand[d].valid && precedes[d][c]) begin
          place = place + 1'b1;
        end
      end
      if (cand[c].valid) begin
        stream_count = stream_count + 1'b1;
        for (int unsigned i = 0; i < Events + Carry; i++) begin
          if (int'(place) == i) begin
            stream[i] = cand[c];
          end
        end
      end
    end
  end

  // output stage

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wm_q         <= '0;
      drop_q       <= '0;
      released_q   <= '0;
      lanes_o      <= '0;
      drop_o       <= '0;
      released_o   <= '0;
      viol_o       <= '0;
      viol_wm_o    <= '0;
      carry_q      <= '0;
      carry_count_q <= '0;
      broken_o     <= '0;
      postpone_count_o <= '0;
      skipped_o    <= '0;
    end else begin
      wm_q       <= wm_i;
      drop_q     <= drop_i;
      released_q <= released_i;
      for (int unsigned k = 0; k < Lanes; k++) begin
        lanes_o[k] <= eval[k].lane;
      end
      drop_o         <= drop_q;
      released_o     <= released_q;
      viol_o         <= stream[Events-1:0];
      viol_wm_o      <= wm_q;
      carry_q        <= stream[Events+Carry-1:Events];
      carry_count_q  <= '0;
      if (int'(stream_count) > Events) begin
        carry_count_q <= CarryWidth'(int'(stream_count) - Events);
        if (stream[Events].second_itime < wm_q) begin
          viol_wm_o <= stream[Events].second_itime;
        end
      end
      broken_o       <= broken;
      postpone_count_o <= postpone_count_d;
      skipped_o      <= skipped_d;
    end
  end

  // margins
  pd_margin_lanes #(
    .Cfg  (Cfg),
    .Subch(Subch)
  ) u_margin_lanes (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .timing_i     (judged_timing_i),
    .margin_mask_i(margin_mask_i),
    .eval_i       (eval),
    .raa_count_i  (raa_count_i),
    .rise_i       (rise),
    .rule_min_o   (rule_min_o),
    .sample_o     (sample_o)
  );

`ifndef SYNTHESIS
  for (genvar k = 0; k <= Lanes; k++) begin : g_assert
    ap_others_excl_rule: assert property (@(posedge clk_i) disable iff (!rst_ni)
      viol_o[k].valid |-> !viol_o[k].others[viol_o[k].rule]);
    ap_viol_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
      viol_o[k].valid |-> viol_o[k].first_itime <= viol_o[k].second_itime);
    ap_viol_above_wm: assert property (@(posedge clk_i) disable iff (!rst_ni)
      viol_o[k].valid |-> viol_o[k].second_itime >= $past(viol_wm_o));
    if (k > 0) begin : g_later
      ap_viol_time_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
        viol_o[k].valid |-> viol_o[k-1].valid &&
                            viol_o[k-1].second_itime <= viol_o[k].second_itime);
    end
  end
  for (genvar k = 1; k < Lanes; k++) begin : g_order
    ap_lane_time_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_o[k].valid |-> lanes_o[k-1].valid && lanes_o[k-1].itime < lanes_o[k].itime);
  end
  // every rise that is taken lies in the window of loads once a load has arrived
  for (genvar r = 0; r < Ranks; r++) begin : g_rise_window
    ap_rise_in_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rise_i[r].valid && (|load_window_i || load_far_i.old_valid) |->
        in_window(clock_of(rise_i[r].itime), load_far_i.tail, LoadWindow));
  end
  ap_carry_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(stream_count) <= Events + Carry);
  ap_carry_before_wm: assert property (@(posedge clk_i) disable iff (!rst_ni)
    carry_count_q != '0 |-> carry_q[0].second_itime >= viol_wm_o);
  ap_wm_monotone: assert property (@(posedge clk_i) disable iff (!rst_ni)
    viol_wm_o >= $past(viol_wm_o));
`endif

endmodule
