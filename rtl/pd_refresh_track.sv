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

  // Bounds as each lane sees them. Within a clock a bound moves by a few
  // steps, so the walk over the lanes carries small deltas on top of the
  // stored values (or on zero after a start) and tests for zero with compares
  // of the stored values made ahead of it.
  localparam int unsigned DeltaWidth = 4;
  localparam int unsigned ZeroTests  = Lanes + 1;

  typedef logic signed [DeltaWidth-1:0] delta_t;

  logic   [Ranks-1:0]                   started_end;
  logic   [Ranks-1:0]                   low_table_end;
  delta_t [Ranks-1:0]                   low_delta_end;
  logic   [Ranks-1:0]                   skip_end;
  logic   [Ranks-1:0]                   high_table_end;
  delta_t [Ranks-1:0]                   high_delta_end;
  logic   [Ranks-1:0]                   held_end;
  logic   [Ranks-1:0][LaneSrcWidth-1:0] last_src_end;
  logic   [Ranks-1:0]                   rise;
  logic   [Ranks-1:0]                   debt_rise;
  logic   [Ranks-1:0]                   rise_table;
  delta_t [Ranks-1:0]                   rise_delta;
  logic   [Ranks-1:0]                   restart;
  logic   [Ranks-1:0][LaneSrcWidth-1:0] restart_lane;
  logic   [Lanes-1:0]                   lane_started;
  logic   [Lanes-1:0]                   lane_high_table;
  delta_t [Lanes-1:0]                   lane_high_delta;
  logic   [Lanes-1:0][LaneSrcWidth-1:0] lane_src;

  // Stored bounds at or below small counts. After a limit write an offset
  // can lie below zero, so the clamps test for zero or less.
  logic [Ranks-1:0][ZeroTests:0]   low_le;
  logic [Ranks-1:0][ZeroTests-1:0] high_le;

  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      for (int v = -1; v < int'(ZeroTests); v++) begin
        low_le[r][v+1] = low_q[r] <= count_t'(v);
      end
      for (int unsigned v = 0; v < ZeroTests; v++) begin
        high_le[r][v] = high_q[r] <= -count_t'(v);
      end
    end
  end

  always_comb begin
    lane_started    = '0;
    lane_high_table = '0;
    lane_high_delta = '0;
    lane_src        = '0;
    for (int unsigned r = 0; r < Ranks; r++) begin
      logic started;
      logic low_table;
      delta_t low_delta;
      logic skip;
      logic high_table;
      delta_t high_delta;
      logic held;
      logic low_floor;
      logic high_floor;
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

      started         = started_q[r] && !barrier_i.clear;
      low_floor       = 1'b0;
      high_floor      = 1'b0;
      low_table       = 1'b1;
      low_delta       = '0;
      skip            = skip_q[r];
      high_table      = 1'b1;
      high_delta      = '0;
      held            = held_q[r];
      src             = '0;
      rise[r]         = 1'b0;
      debt_rise[r]    = 1'b0;
      rise_table[r]   = 1'b0;
      rise_delta[r]   = '0;
      restart[r]      = 1'b0;
      restart_lane[r] = '0;
      for (int unsigned j = 0; j <= Lanes; j++) begin
        if (drop_at_order(barrier_i, r, j, 1'b0)) begin
          started = 1'b0;
        end

        // rise of both bounds
        if (rise_pos == LaneSrcWidth'(j) && due[r] && started && !restart[r]) begin
          rise[r] = 1'b1;
          // the high bound at or above REF_POSTPONE
          high_floor = !high_table && high_delta <= delta_t'(0);
          for (int unsigned v = 0; v < ZeroTests; v++) begin
            high_floor = high_floor ||
                         (high_table && high_delta == delta_t'(v) && high_le[r][v]);
          end
          if (high_floor) begin
            held = 1'b1;
          end else if (!held) begin
            high_delta = high_delta - delta_t'(1);
          end
          if (skip) begin
            skip = 1'b0;
          end else begin
            low_delta     = low_delta + delta_t'(1);
            debt_rise[r]  = 1'b1;
            rise_table[r] = low_table;
            rise_delta[r] = low_delta;
          end
        end

        if (drop_at_order(barrier_i, r, j, 1'b1)) begin
          started = 1'b0;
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
                high_delta = high_delta + delta_t'(1);
              end
              // the low bound would fall below minus REF_PULLIN
              low_floor = !low_table && low_delta <= delta_t'(0);
              for (int v = -1; v < int'(ZeroTests); v++) begin
                low_floor = low_floor ||
                            (low_table && low_delta == -delta_t'(v) && low_le[r][v+1]);
              end
              if (low_floor) begin
                skip      = 1'b1;
                low_table = 1'b0;
                low_delta = '0;
              end else begin
                low_delta = low_delta - delta_t'(1);
              end
            end else begin
              started         = 1'b1;
              low_table       = 1'b0;
              low_delta       = '0;
              skip            = 1'b0;
              high_table      = 1'b0;
              high_delta      = '0;
              held            = 1'b0;
              restart[r]      = 1'b1;
              restart_lane[r] = LaneSrcWidth'(j);
            end
            src = LaneSrcWidth'(j + 1);
          end
          lane_high_table[j] = high_table;
          lane_high_delta[j] = high_delta;
        end
      end

      started_end[r]    = started;
      low_table_end[r]  = low_table;
      low_delta_end[r]  = low_delta;
      skip_end[r]       = skip;
      high_table_end[r] = high_table;
      high_delta_end[r] = high_delta;
      held_end[r]       = held;
      last_src_end[r]   = src;
    end
  end

  // whole bounds, off the walk
  count_t             low_shift;
  count_t             high_shift;
  count_t [Ranks-1:0] low_end;
  count_t [Ranks-1:0] high_end;
  count_t [Ranks-1:0] rise_low;
  count_t [Lanes-1:0] lane_high;

  always_comb begin
    // the shift is added to the stored bounds beside the walk, not after it
    low_shift  = count_t'(pullin_next_i) - count_t'(pullin_i);
    high_shift = count_t'(postpone_next_i) - count_t'(postpone_i);
    for (int unsigned r = 0; r < Ranks; r++) begin
      count_t low_base;
      count_t high_base;
      low_base    = low_q[r] + low_shift;
      high_base   = high_q[r] + high_shift;
      low_end[r]  = (low_table_end[r] ? low_base : low_shift) + count_t'(low_delta_end[r]);
      high_end[r] = (high_table_end[r] ? high_base : high_shift) + count_t'(high_delta_end[r]);
      rise_low[r] = (rise_table[r] ? low_q[r] : count_t'(0)) + count_t'(rise_delta[r]);
    end
    for (int unsigned k = 0; k < Lanes; k++) begin
      int unsigned rank;
      rank         = int'(lanes_i[k].rank) < Ranks ? int'(lanes_i[k].rank) : 0;
      lane_high[k] = (lane_high_table[k] ? high_q[rank] : count_t'(0)) +
                     count_t'(lane_high_delta[k]);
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
    end else begin
      for (int unsigned r = 0; r < Ranks; r++) begin
        // a rank that is not started waits with the bounds of the point
        started_q[r]       <= started_end[r];
        low_q[r]           <= started_end[r] ? low_end[r] : count_t'(0);
        skip_q[r]          <= started_end[r] && skip_end[r];
        high_q[r]          <= started_end[r] ? high_end[r] : count_t'(0);
        held_q[r]          <= !started_end[r] || held_end[r];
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
      end
    end
  end

endmodule
