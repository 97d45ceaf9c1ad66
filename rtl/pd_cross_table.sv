module pd_cross_table #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  pd_pkg::pd_lanes_t                                   lanes_i,
  input  pd_chk_pkg::pd_cmd_dec_t [pd_pkg::NumLanes-1:0]      dec_i,
  input  pd_chk_pkg::pd_barrier_t                             barrier_i,
  input  logic                                                sweep_i,
  input  pd_chk_pkg::pd_epoch_t                               epoch_i,
  output pd_chk_pkg::pd_ref_t [pd_pkg::NumLanes-1:0]          rd_ref_o,
  output pd_chk_pkg::pd_ref_t [pd_pkg::NumLanes-1:0]          wr_ref_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes = pd_pkg::NumLanes;
  localparam int unsigned Ranks = Cfg.NumRanks;

  // the subchannel's latest RD (kind 0) or WR (kind 1) and the latest of
  // another rank than that one
  typedef struct packed {
    pd_held_t   last;
    logic [3:0] rank;
    pd_held_t   second;
  } pair_t;

  // A drop of rank q hides rank q's RD and WR from the other ranks until rank
  // q issues one again or one of another rank arrives: a lane of rank r can
  // trust its reference once a command of a rank other than r and q has come
  // since the drop, so the first such rank and whether there were several
  // are kept.
  typedef struct packed {
    logic       hidden;
    logic       first_valid;
    logic [3:0] first_rank;
    logic       several;
  } hide_t;

  pair_t [1:0]             pair_q;
  hide_t [1:0][Ranks-1:0]  hide_q;

  logic [1:0][Lanes-1:0] kind_hit;

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      kind_hit[0][j] = dec_i[j].rd;
      kind_hit[1][j] = dec_i[j].wr;
    end
  end

  // helpers take indices and whole fields and read a few bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned rank_of(int unsigned j);
    logic [8:0] place;
    place = place_at(lanes_i, LaneSrcWidth'(j));
    return int'(place[8:5]) < Ranks ? int'(place[8:5]) : 0;
  endfunction

  // latest earlier lane of another rank, else the table pair
  function automatic pd_ref_t read_pair(logic [Lanes-1:0] mask, pair_t pair, int unsigned rank,
                                        int unsigned k, pd_pkg::pd_cmd_e cmd);
    pd_ref_t result;
    logic [LaneSrcWidth:0] pick;
    pick        = newest(mask);
    result      = '0;
    result.bg   = place_at(lanes_i, LaneSrcWidth'(k))[4:2];
    result.bank = place_at(lanes_i, LaneSrcWidth'(k))[1:0];
    result.cmd  = cmd;
    result.st   = CHK_SKIP;
    if (pick[LaneSrcWidth]) begin
      result.st    = CHK_CHECK;
      result.stamp = stamp_of(itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
    end else if (!barrier_i.clear && pair.last.known && int'(pair.rank) != rank) begin
      result.st    = CHK_CHECK;
      result.stale = pair.last.stale;
      result.stamp = pair.last.stamp;
    end else if (!barrier_i.clear && pair.last.known && pair.second.known) begin
      result.st    = CHK_CHECK;
      result.stale = pair.second.stale;
      result.stamp = pair.second.stamp;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // what each lane sees of the drops
  hide_t [Lanes:0][1:0][Ranks-1:0] hide_v;

  always_comb begin
    hide_t [1:0][Ranks-1:0] state;
    state = barrier_i.clear ? '0 : hide_q;
    for (int unsigned j = 0; j <= Lanes; j++) begin
      if (j > 0) begin
        for (int unsigned t = 0; t < 2; t++) begin
          for (int unsigned q = 0; q < Ranks; q++) begin
            if (kind_hit[t][j-1] && state[t][q].hidden) begin
              if (rank_of(j-1) == q) begin
                state[t][q] = '0;
              end else if (!state[t][q].first_valid) begin
                state[t][q].first_valid = 1'b1;
                state[t][q].first_rank  = 4'(rank_of(j-1));
              end else if (int'(state[t][q].first_rank) != rank_of(j-1)) begin
                state[t][q].several = 1'b1;
              end
            end
          end
        end
      end
      for (int unsigned q = 0; q < Ranks; q++) begin
        if (drop_at(barrier_i, q, j)) begin
          for (int unsigned t = 0; t < 2; t++) begin
            state[t][q]        = '0;
            state[t][q].hidden = 1'b1;
          end
        end
      end
      hide_v[j] = state;
    end
  end

  function automatic logic hidden(hide_t [Ranks-1:0] state, int unsigned rank);
    logic result;
    result = 1'b0;
    for (int unsigned q = 0; q < Ranks; q++) begin
      if (q != rank && state[q].hidden && !state[q].several &&
          !(state[q].first_valid && int'(state[q].first_rank) != rank)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  // per-lane references
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      logic [Lanes-1:0] other;
      pd_ref_t [1:0] found;
      for (int unsigned j = 0; j < Lanes; j++) begin
        other[j] = j < k && lanes_i[j].rank != lanes_i[k].rank;
      end
      for (int unsigned t = 0; t < 2; t++) begin
        found[t] = read_pair(other & kind_hit[t], pair_q[t], rank_of(k), k,
                             t == 0 ? pd_pkg::CMD_RD : pd_pkg::CMD_WR);
        if (found[t].st == CHK_CHECK && hidden(hide_v[k][t], rank_of(k))) begin
          found[t].st = CHK_SKIP;
        end
        // with one rank the cross-rank rules have nothing to check against
        if (Ranks < 2) begin
          found[t].st = CHK_NONE;
        end
      end
      rd_ref_o[k] = found[0];
      wr_ref_o[k] = found[1];
    end
  end

  // end of clock: the newest becomes the latest, and what it saw of another
  // rank the second
  pd_ref_t [1:0] second;

  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      logic [LaneSrcWidth:0] pick;
      logic [Lanes-1:0] other;
      int unsigned last;
      pick = newest(kind_hit[t]);
      last = int'(pick[LaneSrcWidth-1:0]);
      for (int unsigned j = 0; j < Lanes; j++) begin
        other[j] = j < last && kind_hit[t][j] &&
                   lanes_i[j].rank != place_at(lanes_i, LaneSrcWidth'(last))[8:5];
      end
      second[t] = read_pair(other, pair_q[t], rank_of(last), last, pd_pkg::CMD_NONE);
      if (!pick[LaneSrcWidth]) begin
        second[t].st = CHK_NONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
      hide_q <= '0;
    end else begin
      hide_q <= hide_v[Lanes];
      for (int unsigned t = 0; t < 2; t++) begin
        logic [LaneSrcWidth:0] pick;
        pair_t next;
        pick = newest(kind_hit[t]);
        next = pair_q[t];
        if (pick[LaneSrcWidth]) begin
          next.last   = held_at(1'b1, itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
          next.rank   = 4'(rank_of(pick[LaneSrcWidth-1:0]));
          next.second = held_of(second[t].st == CHK_CHECK, second[t]);
        end else if (barrier_i.clear) begin
          next.last.known   = 1'b0;
          next.second.known = 1'b0;
        end
        next.last   = swept(next.last, sweep_i, epoch_i);
        next.second = swept(next.second, sweep_i, epoch_i);
        pair_q[t] <= next;
      end
    end
  end

endmodule
