module pd_refresh_track #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  pd_pkg::pd_lanes_t                                    lanes_i,
  input  pd_chk_pkg::pd_barrier_t                              barrier_i,
  input  logic [pd_pkg::NumLanes-1:0]                          done_i,
  input  logic [pd_pkg::NumLanes-1:0]                          unknown_i,
  input  pd_pkg::pd_treg_t                                     refi_i,
  // the debt limits of this clock and of the next
  input  pd_pkg::pd_treg_t                                     postpone_i,
  input  pd_pkg::pd_treg_t                                     pullin_i,
  input  pd_pkg::pd_treg_t                                     postpone_next_i,
  input  pd_pkg::pd_treg_t                                     pullin_next_i,
  input  logic [Cfg.NumRanks-1:0]                              due_i,
  input  logic [Cfg.NumRanks-1:0][pd_pkg::NumLanes-1:0]        after_i,
  input  pd_pkg::pd_itime_t [pd_pkg::NumLanes-1:0]             restart_i,
  output logic [Cfg.NumRanks-1:0]                              known_o,
  output pd_pkg::pd_itime_t [Cfg.NumRanks-1:0]                 deadline_o,
  output pd_chk_pkg::pd_ref_t [pd_pkg::NumLanes-1:0]           prev_o,
  output pd_pkg::pd_itime_t [pd_pkg::NumLanes-1:0]             prev_itime_o,
  output pd_chk_pkg::pd_chk_st_e [pd_pkg::NumLanes-1:0]        pullin_o,
  output logic [pd_pkg::NumLanes-1:0][pd_chk_pkg::CountWidth-1:0] ahead_o,
  output pd_chk_pkg::pd_rise_t [Cfg.NumRanks-1:0]              rise_o,
  output logic                                                 hold_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes = pd_pkg::NumLanes;
  localparam int unsigned Ranks = Cfg.NumRanks;

  typedef logic signed [CountWidth-1:0] count_t;
  typedef logic [LaneSrcWidth-1:0]      lanes_t;

  // The low bound is kept as its height above minus REF_PULLIN and the high
  // bound as its depth below REF_POSTPONE, so that the clamps of both bounds
  // are compares with zero and the registers are needed only in the rule
  // evaluation. The bounds are counts, so a write of either limit moves the
  // stored offsets by the change in the limit as they are written back.
  logic              [Ranks-1:0] started_q;
  count_t            [Ranks-1:0] low_q;
  logic              [Ranks-1:0] skip_q;
  count_t            [Ranks-1:0] high_q;
  logic              [Ranks-1:0] held_q;
  pd_pkg::pd_itime_t [Ranks-1:0] deadline_q;
  pd_pkg::pd_itime_t [Ranks-1:0] last_itime_q;
  pd_pkg::pd_cmd_e   [Ranks-1:0] last_cmd_q;
  pd_pkg::pd_itime_t [Ranks-1:0] next_deadline_q;
  logic              [Ranks-1:0] moved_q;

  // While tREFI is zero no rise is taken and the stored rise times are void.
  // The first lane that reads a nonzero tREFI again sets every rank's next
  // rise tREFI after its own time. A rank that is paused is not known to the
  // deadline compare, so no rise can be due.
  logic paused_q;
  logic resume;

  assign resume     = paused_q && refi_i != '0 && lanes_i[0].valid;
  assign known_o    = paused_q ? '0 : started_q;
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

  // Clamp tests of the stored bounds, against every count of refreshes that
  // one clock can bring. After a limit write an offset can lie below zero, so
  // the tests are for that count or less.
  localparam int unsigned Tests = 2 ** LaneSrcWidth;

  logic [Ranks-1:0][Tests-1:0] low_le;
  logic [Ranks-1:0][Tests-1:0] high_le;

  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      for (int unsigned v = 0; v < Tests; v++) begin
        low_le[r][v]  = low_q[r] <= count_t'(v) - count_t'(1);
        high_le[r][v] = high_q[r] <= -count_t'(v);
      end
    end
  end

  // Both bounds after one clock's refreshes of a started rank, as the stored
  // bound (table) or zero plus a small delta. The rank's refreshes are
  // counted ahead of the rise and behind it, so the clamps only pick among
  // the tests above and nothing is carried from lane to lane.
  localparam int unsigned DeltaWidth = 4;

  typedef logic signed [DeltaWidth-1:0] delta_t;

  typedef struct packed {
    logic   low_table;
    delta_t low_delta;
    logic   skip;
    logic   high_table;
    delta_t high_delta;
    logic   held;
  } bounds_t;

  function automatic bounds_t settle(logic [Tests-1:0] low_tests, logic [Tests-1:0] high_tests,
                                     logic skip, logic held, lanes_t total,
                                     lanes_t leading, lanes_t trailing, logic rising);
    bounds_t result;
    lanes_t  first;
    lanes_t  rest;
    logic    raise;
    logic    absorbed;
    delta_t  high_delta;
    logic    high_held;

    raise = !skip;

    result.low_table  = 1'b1;
    result.high_table = 1'b1;

    // low bound
    if (!rising) begin
      if (total != '0 && low_tests[total]) begin
        result.low_table = 1'b0;
        result.low_delta = '0;
        result.skip      = 1'b1;
      end else begin
        result.low_delta = -delta_t'(total);
        result.skip      = skip;
      end
    end else if (leading != '0 && low_tests[leading]) begin
      result.low_table = 1'b0;
      result.low_delta = '0;
      result.skip      = trailing != '0;
    end else if (trailing != '0 && low_tests[total-lanes_t'(raise)]) begin
      result.low_table = 1'b0;
      result.low_delta = '0;
      result.skip      = 1'b1;
    end else begin
      result.low_delta = delta_t'(raise) - delta_t'(total);
      result.skip      = 1'b0;
    end

    // high bound
    rest = total;
    if (!rising) begin
      high_delta = '0;
      high_held  = held;
    end else begin
      first      = leading != '0 ? leading - lanes_t'(held) : '0;
      high_held  = leading == '0 && held;
      absorbed   = high_tests[first] || high_held;
      high_delta = absorbed ? delta_t'(first) : delta_t'(first) - delta_t'(1);
      high_held  = absorbed;
      rest       = trailing;
    end
    if (rest != '0) begin
      result.high_delta = high_delta + delta_t'(rest) - delta_t'(high_held);
      result.held       = 1'b0;
    end else begin
      result.high_delta = high_delta;
      result.held       = high_held;
    end

    return result;
  endfunction

  // count of set lanes, summed in pairs
  function automatic lanes_t count_lanes(logic [Lanes-1:0] mask);
    lanes_t [Lanes-1:0] part;
    for (int unsigned j = 0; j < Lanes; j++) begin
      part[j] = lanes_t'(mask[j]);
    end
    for (int unsigned step = 1; step < Lanes; step = step * 2) begin
      for (int unsigned j = 0; j + step < Lanes; j += 2 * step) begin
        part[j] = part[j] + part[j+step];
      end
    end
    return part[0];
  endfunction

  // events of each rank by lane position
  logic    [Ranks-1:0]                   started_end;
  bounds_t [Ranks-1:0]                   bounds_end;
  logic    [Ranks-1:0]                   rise;
  logic    [Ranks-1:0]                   debt_rise;
  lanes_t  [Ranks-1:0]                   rise_count;
  logic    [Ranks-1:0]                   restart;
  logic    [Ranks-1:0][Lanes-1:0]        restart_last;
  logic    [Ranks-1:0][LaneSrcWidth-1:0] last_src_end;
  logic    [Lanes-1:0]                   lane_started;
  logic    [Lanes-1:0]                   lane_high_table;
  delta_t  [Lanes-1:0]                   lane_high_delta;
  logic    [Lanes-1:0][LaneSrcWidth-1:0] lane_src;

  always_comb begin
    lane_started    = '0;
    lane_high_table = '0;
    lane_high_delta = '0;
    lane_src        = '0;
    for (int unsigned r = 0; r < Ranks; r++) begin
      logic                  start;
      pd_hit_t               kill;
      logic [Lanes-1:0]      done;
      logic [Lanes-1:0]      ahead_of_rise;
      logic                  open;
      logic                  killed;
      logic                  live;
      logic [Lanes:0]        started;
      logic [Lanes-1:0]      restart_at;
      logic [LaneSrcWidth:0] newest_done;

      start = started_q[r] && !barrier_i.clear;
      kill  = drop_hit(barrier_i, r);
      for (int unsigned j = 0; j < Lanes; j++) begin
        done[j] = done_i[j] && int'(lanes_i[j].rank) == int'(r);
      end

      // lanes ahead of the rise position
      open = 1'b1;
      for (int unsigned j = 0; j < Lanes; j++) begin
        open             = open && !after_i[r][j];
        ahead_of_rise[j] = open;
      end

      // A drop before the rise position, or an early one at it, comes first.
      killed = barrier_i.early[r][0];
      for (int unsigned p = 0; p < Lanes; p++) begin
        killed = killed || (ahead_of_rise[p] && (barrier_i.late[r][p] || barrier_i.early[r][p+1]));
      end
      rise[r] = due[r] && start && !killed;

      // started ahead of each position: by the stored state or by a refresh
      // of the rank, with no drop of the rank since
      for (int unsigned p = 0; p <= Lanes; p++) begin
        live = start;
        for (int unsigned i = 0; i <= p; i++) begin
          live = live && !kill[i];
        end
        for (int unsigned i = 0; i < p; i++) begin
          logic kept;
          kept = done[i];
          for (int unsigned q = i + 1; q <= p; q++) begin
            kept = kept && !kill[q];
          end
          live = live || kept;
        end
        started[p] = live;
      end
      started_end[r] = started[Lanes];
      restart_at = done & ~started[Lanes-1:0];
      restart[r] = |restart_at;
      for (int unsigned j = 0; j < Lanes; j++) begin
        restart_last[r][j] = restart_at[j];
        for (int unsigned i = j + 1; i < Lanes; i++) begin
          restart_last[r][j] = restart_last[r][j] && !restart_at[i];
        end
      end

      // rise of the low bound
      rise_count[r] = count_lanes(done & ahead_of_rise);
      debt_rise[r]  = rise[r] && !skip_q[r] &&
                      !(rise_count[r] != '0 && low_le[r][rise_count[r]]);

      // Bounds at each lane of the rank and at the end of the clock. Without
      // a restart the rank saw no drop up to there, so the rise is the due
      // deadline alone. After a restart both bounds count up from zero.
      for (int unsigned t = 0; t <= Lanes; t++) begin
        logic [Lanes-1:0] upto;
        logic [Lanes-1:0] newer;
        logic             restarted;
        logic             later;
        lanes_t           since;
        bounds_t          bounds;
        for (int unsigned j = 0; j < Lanes; j++) begin
          upto[j] = j <= t;
        end
        later  = t == Lanes || !ahead_of_rise[t%Lanes];
        bounds = settle(low_le[r], high_le[r], skip_q[r], held_q[r], count_lanes(done & upto),
                        count_lanes(done & upto & ahead_of_rise),
                        count_lanes(done & upto & ~ahead_of_rise), due[r] && later);
        restarted = 1'b0;
        since     = '0;
        newer     = '0;
        for (int j = Lanes - 1; j >= 0; j--) begin
          if (upto[j]) begin
            if (restart_at[j] && !restarted) begin
              since = count_lanes(done & upto & newer);
            end
            restarted = restarted || restart_at[j];
            newer[j]  = 1'b1;
          end
        end
        if (restarted) begin
          bounds.low_table  = 1'b0;
          bounds.low_delta  = '0;
          bounds.skip       = since != '0;
          bounds.high_table = 1'b0;
          bounds.high_delta = delta_t'(since);
          bounds.held       = 1'b0;
        end
        if (t == Lanes) begin
          bounds_end[r] = bounds;
        end else if (int'(lanes_i[t].rank) == int'(r)) begin
          lane_started[t]    = started[t];
          lane_high_table[t] = bounds.high_table;
          lane_high_delta[t] = bounds.high_delta;
        end
      end

      // previous refresh of the rank ahead of each lane
      for (int unsigned k = 0; k < Lanes; k++) begin
        logic [Lanes-1:0] earlier;
        for (int unsigned j = 0; j < Lanes; j++) begin
          earlier[j] = j < k;
        end
        if (int'(lanes_i[k].rank) == int'(r)) begin
          newest_done = newest(done & earlier);
          lane_src[k] = newest_done[LaneSrcWidth] ? newest_done[LaneSrcWidth-1:0] + 1'b1 : '0;
        end
      end
      newest_done     = newest(done);
      last_src_end[r] = newest_done[LaneSrcWidth] ? newest_done[LaneSrcWidth-1:0] + 1'b1 : '0;
    end
  end

  // Whole bounds. Every stored bound plus each delta that a clock can bring
  // is summed from the registers, so only a select follows the clamps. The
  // limits of the next clock come straight from the register block, so each
  // sum takes them in its last add.
  localparam int unsigned LowSteps  = Lanes + 2;
  localparam int unsigned HighSteps = Lanes + 2;
  localparam int unsigned RiseSteps = Lanes + 1;

  count_t                            low_shift;
  count_t [HighSteps-1:0]            high_zero_sum;
  count_t [Ranks-1:0][LowSteps-1:0]  low_sum;
  count_t [Ranks-1:0][HighSteps-1:0] high_sum;
  count_t [Ranks-1:0][RiseSteps-1:0] rise_sum;
  count_t [Ranks-1:0]                low_end;
  count_t [Ranks-1:0]                high_end;
  count_t [Ranks-1:0]                rise_low;

  always_comb begin
    low_shift = count_t'(pullin_next_i) - count_t'(pullin_i);
    for (int unsigned d = 0; d < HighSteps; d++) begin
      high_zero_sum[d] = count_t'(postpone_next_i) +
                         (count_t'(d) - count_t'(1) - count_t'(postpone_i));
    end
    for (int unsigned r = 0; r < Ranks; r++) begin
      for (int unsigned d = 0; d < LowSteps; d++) begin
        low_sum[r][d] = count_t'(pullin_next_i) +
                        (low_q[r] + count_t'(d) - count_t'(Lanes) - count_t'(pullin_i));
      end
      for (int unsigned d = 0; d < HighSteps; d++) begin
        high_sum[r][d] = count_t'(postpone_next_i) +
                         (high_q[r] + count_t'(d) - count_t'(1) - count_t'(postpone_i));
      end
      for (int unsigned d = 0; d < RiseSteps; d++) begin
        rise_sum[r][d] = low_q[r] + count_t'(1) - count_t'(d);
      end
    end

    // delta d of the low bound is entry d + Lanes, of the high bound d + 1
    for (int unsigned r = 0; r < Ranks; r++) begin
      low_end[r]  = low_shift;
      high_end[r] = '0;
      rise_low[r] = '0;
      for (int unsigned d = 0; d < LowSteps; d++) begin
        if (bounds_end[r].low_table && bounds_end[r].low_delta == delta_t'(int'(d) - int'(Lanes))) begin
          low_end[r] = low_sum[r][d];
        end
      end
      for (int unsigned d = 0; d < HighSteps; d++) begin
        if (bounds_end[r].high_delta == delta_t'(int'(d) - 1)) begin
          high_end[r] = bounds_end[r].high_table ? high_sum[r][d] : high_zero_sum[d];
        end
      end
      for (int unsigned d = 0; d < RiseSteps; d++) begin
        if (rise_count[r] == lanes_t'(d)) begin
          rise_low[r] = rise_sum[r][d];
        end
      end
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
      ahead_o[k]     = CountWidth'((lane_high_table[k] ? high_q[rank] : count_t'(0)) +
                                   count_t'(lane_high_delta[k]));
      if (lane_src[k] == '0) begin
        prev_itime_o[k] = last_itime_q[rank];
        prev_o[k].cmd   = last_cmd_q[rank];
      end else begin
        prev_itime_o[k] = itime_at(lanes_i, lane_src[k] - 1'b1);
        prev_o[k].cmd   = cmd_at(lanes_i, lane_src[k] - 1'b1);
      end
      prev_o[k].stamp = stamp_of(prev_itime_o[k]);
      if (done_i[k]) begin
        pullin_o[k]  = lane_started[k] ? CHK_CHECK : CHK_SKIP;
        prev_o[k].st = pullin_o[k];
      end else if (unknown_i[k]) begin
        pullin_o[k]  = CHK_SKIP;
        prev_o[k].st = CHK_SKIP;
      end
    end
  end

  // Every rise of the low bound goes out per rank. The checker builds the
  // postponement events from these, so the report slot stays empty.
  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      rise_o[r].valid = debt_rise[r];
      rise_o[r].debt  = rise_low[r];
      rise_o[r].itime = deadline_q[r];
    end
  end

  assign hold_o = 1'b0;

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
      next_deadline_q <= '0;
      moved_q         <= '0;
      paused_q        <= 1'b1;
    end else begin
      paused_q <= refi_i == '0 || (paused_q && !lanes_i[0].valid);
      for (int unsigned r = 0; r < Ranks; r++) begin
        // a rank that is not started waits with the bounds of the point
        started_q[r]       <= started_end[r];
        low_q[r]           <= started_end[r] ? low_end[r] : count_t'(0);
        skip_q[r]          <= started_end[r] && bounds_end[r].skip;
        high_q[r]          <= started_end[r] ? high_end[r] : count_t'(0);
        held_q[r]          <= !started_end[r] || bounds_end[r].held;
        // the next deadline is summed a clock ahead, which holds because a
        // rank's deadlines are at least two clocks apart
        next_deadline_q[r] <= deadline_q[r] + pd_pkg::pd_itime_t'(refi_i);
        moved_q[r]         <= restart[r] || rise[r] || resume;
        for (int unsigned j = 0; j < Lanes; j++) begin
          if (restart_last[r][j]) begin
            deadline_q[r] <= restart_i[j];
          end
        end
        if (!restart[r] && resume) begin
          deadline_q[r] <= restart_i[0];
        end else if (!restart[r] && rise[r]) begin
          deadline_q[r] <= next_deadline_q[r];
        end
        if (last_src_end[r] != '0) begin
          last_itime_q[r] <= itime_at(lanes_i, last_src_end[r] - 1'b1);
          last_cmd_q[r]   <= cmd_at(lanes_i, last_src_end[r] - 1'b1);
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar r = 0; r < Ranks; r++) begin : g_rank
    // a rank that has not started holds its bounds at the point
    ap_idle_bounds: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !started_q[r] |-> low_q[r] == '0 && high_q[r] == '0 && held_q[r] && !skip_q[r]);

    // every delta of the clock has its sum
    ap_low_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_end[r] && bounds_end[r].low_table |->
      bounds_end[r].low_delta >= -delta_t'(Lanes) && bounds_end[r].low_delta <= delta_t'(1));

    ap_high_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_end[r] |-> bounds_end[r].high_delta >= -delta_t'(1) &&
                         bounds_end[r].high_delta <= delta_t'(Lanes) &&
                         (bounds_end[r].high_table || !bounds_end[r].high_delta[DeltaWidth-1]));

    // a restart leaves nothing owed
    ap_restart_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart[r] && started_end[r] |-> !bounds_end[r].held && !bounds_end[r].low_table);
  end
`endif

endmodule
