module pd_refresh_track #(
    parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
    input  logic                                                                       clk_i,
    input  logic                                                                       rst_ni,
    input  pd_pkg::pd_lanes_t                                                          lanes_i,
    input  pd_chk_pkg::pd_barrier_t                                                    barrier_i,
    input  logic                    [pd_pkg::NumLanes-1:0]                             done_i,
    input  logic                    [pd_pkg::NumLanes-1:0]                             unknown_i,
    input  pd_pkg::pd_treg_t                                                           refi_i,
    input  logic                    [    Cfg.NumRanks-1:0]                             due_i,
    input  logic                    [    Cfg.NumRanks-1:0][      pd_pkg::NumLanes-1:0] after_i,
    input  pd_pkg::pd_itime_t       [pd_pkg::NumLanes-1:0]                             restart_i,
    output logic                    [    Cfg.NumRanks-1:0]                             known_o,
    output pd_pkg::pd_itime_t       [    Cfg.NumRanks-1:0]                             deadline_o,
    output pd_chk_pkg::pd_ref_t     [pd_pkg::NumLanes-1:0]                             prev_o,
    output pd_chk_pkg::pd_chk_st_e  [pd_pkg::NumLanes-1:0]                             pullin_o,
    output logic                    [pd_pkg::NumLanes-1:0][pd_chk_pkg::CountWidth-1:0] ahead_o,
    output pd_chk_pkg::pd_post_t                                                       post_o,
    output pd_chk_pkg::pd_rise_t    [    Cfg.NumRanks-1:0]                             rise_o,
    output logic                                                                       hold_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes = pd_pkg::NumLanes;
  localparam int unsigned Ranks = Cfg.NumRanks;

  typedef logic signed [CountWidth-1:0] count_t;

  // The low bound is kept as its height above minus REF_PULLIN and the high
  // bound as its depth below REF_POSTPONE, so that the clamps of both bounds
  // are compares with zero and the registers are needed only in the rule
  // evaluation.
  logic              [Ranks-1:0] started_q;
  count_t            [Ranks-1:0] low_q;
  logic              [Ranks-1:0] skip_q;
  count_t            [Ranks-1:0] high_q;
  logic              [Ranks-1:0] held_q;
  pd_pkg::pd_itime_t [Ranks-1:0] deadline_q;
  pd_pkg::pd_itime_t [Ranks-1:0] last_itime_q;
  pd_pkg::pd_cmd_e   [Ranks-1:0] last_cmd_q;
  pd_post_t          [Ranks-1:0] pending_q;
  pd_pkg::pd_itime_t [Ranks-1:0] next_deadline_q;
  logic              [Ranks-1:0] moved_q;

  assign known_o    = started_q;
  assign deadline_o = deadline_q;

  // The deadline compares were made a clock earlier against the deadline of
  // then. A deadline that moved since is at least tREFI away, so its rank
  // cannot be due in this clock.
  logic [Ranks-1:0] due;

  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      due[r] = due_i[r] && started_q[r] && !moved_q[r];
    end
  end

  // bounds as each lane sees them
  logic   [Ranks-1:0]                   started_end;
  count_t [Ranks-1:0]                   low_end;
  logic   [Ranks-1:0]                   skip_end;
  count_t [Ranks-1:0]                   high_end;
  logic   [Ranks-1:0]                   held_end;
  logic   [Ranks-1:0][LaneSrcWidth-1:0] last_src_end;
  logic   [Ranks-1:0]                   rise;
  logic   [Ranks-1:0]                   debt_rise;
  count_t [Ranks-1:0]                   rise_low;
  logic   [Ranks-1:0][LaneSrcWidth-1:0] rise_src;
  logic   [Ranks-1:0]                   restart;
  logic   [Ranks-1:0][LaneSrcWidth-1:0] restart_lane;
  logic   [Lanes-1:0]                   lane_started;
  count_t [Lanes-1:0]                   lane_high;
  logic   [Lanes-1:0][LaneSrcWidth-1:0] lane_src;

  always_comb begin
    lane_started = '0;
    lane_high    = '0;
    lane_src     = '0;
    for (int unsigned r = 0; r < Ranks; r++) begin
      logic started;
      count_t low;
      logic skip;
      count_t high;
      logic held;
      logic [LaneSrcWidth-1:0] src;
      logic [LaneSrcWidth-1:0] rise_pos;
      logic [LaneSrcWidth:0] first_after;

      first_after = '0;
      for (int j = Lanes - 1; j >= 0; j--) begin
        if (after_i[r][j]) begin
          first_after = {1'b1, LaneSrcWidth'(j)};
        end
      end
      rise_pos = first_after[LaneSrcWidth] ? first_after[LaneSrcWidth-1:0] : LaneSrcWidth'(Lanes);

      started = started_q[r];
      low = low_q[r];
      skip = skip_q[r];
      high = high_q[r];
      held = held_q[r];
      src = '0;
      rise[r] = 1'b0;
      debt_rise[r] = 1'b0;
      rise_low[r] = '0;
      rise_src[r] = '0;
      restart[r] = 1'b0;
      restart_lane[r] = '0;
      if (barrier_i.clear) begin
        started = 1'b0;
      end
      for (int unsigned j = 0; j <= Lanes; j++) begin
        if (drop_at(barrier_i, r, j)) begin
          started = 1'b0;
        end

        // rise of both bounds
        if (rise_pos == LaneSrcWidth'(j) && due[r] && started && !restart[r]) begin
          rise[r] = 1'b1;
          if (high == '0) begin
            held = 1'b1;
          end else if (!held) begin
            high = high - count_t'(1);
          end
          if (skip) begin
            skip = 1'b0;
          end else begin
            low          = low + count_t'(1);
            debt_rise[r] = 1'b1;
            rise_low[r]  = low;
            rise_src[r]  = src;
          end
        end

        // refresh
        if (j < Lanes && int'(lanes_i[j].rank) == int'(r)) begin
          lane_started[j] = started;
          lane_src[j]     = src;
          if (done_i[j]) begin
            if (started) begin
              if (held) begin
                held = 1'b0;
              end else begin
                high = high + count_t'(1);
              end
              if (low == '0) begin
                skip = 1'b1;
              end else begin
                low = low - count_t'(1);
              end
            end else begin
              started         = 1'b1;
              low             = '0;
              skip            = 1'b0;
              high            = '0;
              held            = 1'b0;
              restart[r]      = 1'b1;
              restart_lane[r] = LaneSrcWidth'(j);
            end
            src = LaneSrcWidth'(j + 1);
          end
          lane_high[j] = high;
        end
      end

      // a rank that is not started waits with the bounds of the point
      if (!started) begin
        low  = '0;
        skip = 1'b0;
        high = '0;
        held = 1'b1;
      end
      started_end[r]  = started;
      low_end[r]      = low;
      skip_end[r]     = skip;
      high_end[r]     = high;
      held_end[r]     = held;
      last_src_end[r] = src;
    end
  end

  // per-lane pull-in checks, with the high bound's depth as the count
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      int unsigned rank;
      rank           = int'(lanes_i[k].rank) < Ranks ? int'(lanes_i[k].rank) : 0;
      prev_o[k]      = '0;
      prev_o[k].bg   = lanes_i[k].bg;
      prev_o[k].bank = lanes_i[k].bank;
      pullin_o[k]    = CHK_NONE;
      ahead_o[k]     = CountWidth'(lane_high[k]);
      if (lane_src[k] == '0) begin
        prev_o[k].itime = last_itime_q[rank];
        prev_o[k].cmd   = last_cmd_q[rank];
      end else begin
        prev_o[k].itime = itime_at(lanes_i, lane_src[k] - 1'b1);
        prev_o[k].cmd   = cmd_at(lanes_i, lane_src[k] - 1'b1);
      end
      if (done_i[k]) begin
        pullin_o[k]  = lane_started[k] ? CHK_CHECK : CHK_SKIP;
        prev_o[k].st = pullin_o[k];
      end else if (unknown_i[k]) begin
        pullin_o[k]  = CHK_SKIP;
        prev_o[k].st = CHK_SKIP;
      end
    end
  end

  // rises of this clock, one report slot
  pd_post_t [Ranks-1:0] rising;
  pd_post_t [Ranks-1:0] waiting;
  logic     [Ranks-1:0] emit;

  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      rising[r]       = '0;
      rising[r].valid = debt_rise[r];
      rising[r].rank  = pd_pkg::pd_rank_t'(r);
      rising[r].itime = deadline_q[r];
      rising[r].debt  = rise_low[r];
      rising[r].check = debt_rise[r];
      if (rise_src[r] == '0) begin
        rising[r].ref_itime = last_itime_q[r];
        rising[r].ref_cmd   = last_cmd_q[r];
      end else begin
        rising[r].ref_itime = itime_at(lanes_i, rise_src[r] - 1'b1);
        rising[r].ref_cmd   = cmd_at(lanes_i, rise_src[r] - 1'b1);
      end
      waiting[r] = pending_q[r].valid ? pending_q[r] : rising[r];
      rise_o[r].valid = debt_rise[r];
      rise_o[r].debt = rising[r].debt;
      rise_o[r].itime = deadline_q[r];
    end
    emit = '0;
    for (int r = Ranks - 1; r >= 0; r--) begin
      if (waiting[r].valid) begin
        emit = Ranks'(1) << r;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= '0;
      low_q           <= '0;
      skip_q          <= '0;
      high_q          <= '0;
      held_q          <= '1;
      deadline_q      <= '0;
      last_itime_q    <= '0;
      last_cmd_q      <= '{default: pd_pkg::CMD_NONE};
      pending_q       <= '0;
      post_o          <= '0;
      next_deadline_q <= '0;
      moved_q         <= '0;
    end else begin
      post_o <= '0;
      for (int unsigned r = 0; r < Ranks; r++) begin
        started_q[r]       <= started_end[r];
        low_q[r]           <= low_end[r];
        skip_q[r]          <= skip_end[r];
        high_q[r]          <= high_end[r];
        held_q[r]          <= held_end[r];
        // the next deadline is summed a clock ahead, which holds because a
        // rank's deadlines are at least two clocks apart
        next_deadline_q[r] <= deadline_q[r] + pd_pkg::pd_itime_t'(refi_i);
        moved_q[r]         <= restart[r] || rise[r];
        for (int unsigned j = 0; j < Lanes; j++) begin
          if (restart[r] && int'(restart_lane[r]) == int'(j)) begin
            deadline_q[r] <= restart_i[j];
          end
        end
        if (!restart[r] && rise[r]) begin
          deadline_q[r] <= next_deadline_q[r];
        end
        if (last_src_end[r] != '0) begin
          last_itime_q[r] <= itime_at(lanes_i, last_src_end[r] - 1'b1);
          last_cmd_q[r]   <= cmd_at(lanes_i, last_src_end[r] - 1'b1);
        end
        if (emit[r]) begin
          post_o <= waiting[r];
        end
        // a rank rises at most once in tREFI, so a waiting rise is never overwritten
        pending_q[r] <= emit[r] ? (pending_q[r].valid && debt_rise[r] ? rising[r] : '0) : waiting[r];
      end
    end
  end

  // a rise that waits for the report slot holds the watermark
  always_comb begin
    hold_o = 1'b0;
    for (int unsigned r = 0; r < Ranks; r++) begin
      hold_o = hold_o || (waiting[r].valid && !emit[r]);
    end
  end

endmodule
