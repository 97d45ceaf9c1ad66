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
  input  logic [Cfg.NumRanks-1:0]                              due_i,
  input  logic [Cfg.NumRanks-1:0][pd_pkg::NumLanes-1:0]        after_i,
  input  pd_pkg::pd_itime_t [pd_pkg::NumLanes-1:0]             restart_i,
  output logic [Cfg.NumRanks-1:0]                              known_o,
  output pd_pkg::pd_itime_t [Cfg.NumRanks-1:0]                 deadline_o,
  output pd_chk_pkg::pd_ref_t [pd_pkg::NumLanes-1:0]           prev_o,
  output pd_chk_pkg::pd_chk_st_e [pd_pkg::NumLanes-1:0]        pullin_o,
  output logic [pd_pkg::NumLanes-1:0][pd_chk_pkg::CountWidth-1:0] ahead_o,
  output pd_chk_pkg::pd_post_t                                 post_o,
  output pd_chk_pkg::pd_rise_t [Cfg.NumRanks-1:0]              rise_o,
  output logic                                                 hold_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes      = pd_pkg::NumLanes;
  localparam int unsigned Ranks      = Cfg.NumRanks;
  localparam int unsigned DeltaWidth = 4;

  typedef logic signed [CountWidth-1:0] debt_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;

  logic [Ranks-1:0]              known_q;
  debt_t [Ranks-1:0]             debt_q;
  pd_pkg::pd_itime_t [Ranks-1:0] deadline_q;
  pd_pkg::pd_itime_t [Ranks-1:0] last_itime_q;
  pd_pkg::pd_cmd_e [Ranks-1:0]   last_cmd_q;
  pd_post_t [Ranks-1:0]          pending_q;
  pd_pkg::pd_itime_t [Ranks-1:0] next_deadline_q;
  logic [Ranks-1:0]              moved_q;

  assign known_o    = known_q;
  assign deadline_o = deadline_q;

  // The deadline compares were made a clock earlier against the deadline of
  // then. A deadline that moved since is at least tREFI away, so its rank
  // cannot be due in this clock.
  logic [Ranks-1:0]            due;
  logic [Ranks-1:0][Lanes-1:0] after_deadline;

  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      due[r]            = due_i[r] && known_q[r] && !moved_q[r];
      after_deadline[r] = after_i[r];
    end
  end

  // debt as each lane sees it: a small delta on top of the table's debt
  logic [Ranks-1:0]                          known_end;
  logic [Ranks-1:0]                          from_table_end;
  delta_t [Ranks-1:0]                        delta_end;
  logic [Ranks-1:0][LaneSrcWidth-1:0]        last_src_end;
  logic [Ranks-1:0]                          rise;
  delta_t [Ranks-1:0]                        rise_delta;
  logic [Ranks-1:0][LaneSrcWidth-1:0]        rise_src;
  logic [Ranks-1:0]                          restart;
  logic [Ranks-1:0][LaneSrcWidth-1:0]        restart_lane;
  logic [Lanes-1:0]                          lane_known;
  logic [Lanes-1:0]                          lane_from_table;
  delta_t [Lanes-1:0]                        lane_delta;
  logic [Lanes-1:0][LaneSrcWidth-1:0]        lane_src;

  always_comb begin
    lane_known      = '0;
    lane_from_table = '0;
    lane_delta      = '0;
    lane_src        = '0;
    for (int unsigned r = 0; r < Ranks; r++) begin
      logic known;
      logic from_table;
      delta_t delta;
      logic [LaneSrcWidth-1:0] src;
      logic [LaneSrcWidth-1:0] rise_pos;
      logic [LaneSrcWidth:0] first_after;

      first_after = '0;
      for (int j = Lanes - 1; j >= 0; j--) begin
        if (after_deadline[r][j]) begin
          first_after = {1'b1, LaneSrcWidth'(j)};
        end
      end
      rise_pos = first_after[LaneSrcWidth] ? first_after[LaneSrcWidth-1:0] : LaneSrcWidth'(Lanes);

      known           = known_q[r] && !barrier_i.clear;
      from_table      = 1'b1;
      delta           = '0;
      src             = '0;
      rise[r]         = 1'b0;
      rise_delta[r]   = '0;
      rise_src[r]     = '0;
      restart[r]      = 1'b0;
      restart_lane[r] = '0;
      for (int unsigned j = 0; j <= Lanes; j++) begin
        if (drop_at(barrier_i, r, j)) begin
          known = 1'b0;
        end
        if (rise_pos == LaneSrcWidth'(j) && due[r] && known && from_table) begin
          delta         = delta + delta_t'(1);
          rise[r]       = 1'b1;
          rise_delta[r] = delta;
          rise_src[r]   = src;
        end
        if (j < Lanes && int'(lanes_i[j].rank) == int'(r)) begin
          lane_known[j]      = known;
          lane_from_table[j] = from_table;
          lane_src[j]        = src;
          if (done_i[j]) begin
            if (known) begin
              delta = delta - delta_t'(1);
            end else begin
              known           = 1'b1;
              from_table      = 1'b0;
              delta           = '0;
              restart[r]      = 1'b1;
              restart_lane[r] = LaneSrcWidth'(j);
            end
            src = LaneSrcWidth'(j + 1);
          end
          lane_delta[j] = delta;
        end
      end
      known_end[r]      = known;
      from_table_end[r] = from_table;
      delta_end[r]      = delta;
      last_src_end[r]   = src;
    end
  end

  // per-lane pull-in checks
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      int unsigned rank;
      debt_t after;
      rank   = int'(lanes_i[k].rank) < Ranks ? int'(lanes_i[k].rank) : 0;
      after  = (lane_from_table[k] ? debt_q[rank] : debt_t'(0)) + debt_t'(lane_delta[k]);
      prev_o[k]       = '0;
      prev_o[k].bg    = lanes_i[k].bg;
      prev_o[k].bank  = lanes_i[k].bank;
      pullin_o[k]     = CHK_NONE;
      ahead_o[k]      = CountWidth'(-after);
      if (lane_src[k] == '0) begin
        prev_o[k].itime = last_itime_q[rank];
        prev_o[k].cmd   = last_cmd_q[rank];
      end else begin
        prev_o[k].itime = itime_at(lanes_i, lane_src[k] - 1'b1);
        prev_o[k].cmd   = cmd_at(lanes_i, lane_src[k] - 1'b1);
      end
      if (done_i[k]) begin
        pullin_o[k]  = lane_known[k] ? CHK_CHECK : CHK_SKIP;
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
  logic [Ranks-1:0]     emit;

  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      rising[r]        = '0;
      rising[r].valid  = rise[r];
      rising[r].rank   = pd_pkg::pd_rank_t'(r);
      rising[r].itime  = deadline_q[r];
      rising[r].debt   = CountWidth'(debt_q[r] + debt_t'(rise_delta[r]));
      rising[r].check  = rise[r];
      if (rise_src[r] == '0) begin
        rising[r].ref_itime = last_itime_q[r];
        rising[r].ref_cmd   = last_cmd_q[r];
      end else begin
        rising[r].ref_itime = itime_at(lanes_i, rise_src[r] - 1'b1);
        rising[r].ref_cmd   = cmd_at(lanes_i, rise_src[r] - 1'b1);
      end
      waiting[r] = pending_q[r].valid ? pending_q[r] : rising[r];
      rise_o[r].valid = rise[r];
      rise_o[r].debt  = rising[r].debt;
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
      known_q      <= '0;
      debt_q       <= '0;
      deadline_q   <= '0;
      last_itime_q <= '0;
      last_cmd_q   <= '{default: pd_pkg::CMD_NONE};
      pending_q    <= '0;
      post_o       <= '0;
      next_deadline_q <= '0;
      moved_q      <= '0;
    end else begin
      post_o <= '0;
      for (int unsigned r = 0; r < Ranks; r++) begin
        known_q[r] <= known_end[r];
        debt_q[r]  <= (from_table_end[r] ? debt_q[r] : debt_t'(0)) + debt_t'(delta_end[r]);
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
        pending_q[r] <= emit[r] ? (pending_q[r].valid && rise[r] ? rising[r] : '0) : waiting[r];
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
