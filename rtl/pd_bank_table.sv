module pd_bank_table #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  pd_pkg::pd_lanes_t                                  lanes_i,
  input  pd_chk_pkg::pd_cmd_dec_t [pd_pkg::NumLanes-1:0]     dec_i,
  input  pd_chk_pkg::pd_barrier_t                            barrier_i,
  input  logic                                               sweep_i,
  input  pd_chk_pkg::pd_epoch_t                              epoch_i,
  output pd_chk_pkg::pd_ref_t [pd_pkg::NumLanes-1:0]         bank_ref_o,
  output pd_chk_pkg::pd_ref_t [pd_pkg::NumLanes-1:0]         close_ref_o,
  output pd_chk_pkg::pd_ref_t [pd_pkg::NumLanes-1:0]         rd_ref_o,
  output pd_chk_pkg::pd_ref_t [pd_pkg::NumLanes-1:0]         wr_ref_o,
  output pd_chk_pkg::pd_chk_st_e [pd_pkg::NumLanes-1:0]      act_open_o,
  output pd_chk_pkg::pd_chk_st_e [pd_pkg::NumLanes-1:0]      cas_closed_o,
  output logic [pd_pkg::NumLanes-1:0]                        row_known_o,
  output pd_pkg::pd_row_t [pd_pkg::NumLanes-1:0]             row_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes        = pd_pkg::NumLanes;
  localparam int unsigned Ranks        = Cfg.NumRanks;
  localparam int unsigned BanksPerRank = Cfg.NumBankGroups * Cfg.NumBanksPerGroup;
  localparam int unsigned Banks        = Ranks * BanksPerRank;
  localparam int unsigned BankWidth    = pd_pkg::clog2_min1(BanksPerRank);

  typedef logic [BanksPerRank-1:0] bank_mask_t;
  typedef logic [BanksPerRank-1:0][BanksPerRank-1:0] age_t;
  typedef logic [BanksPerRank-1:0][BankWidth-1:0] order_t;

  // Table. The known bit of the closer, RD and WR times is whether the bank
  // has one (closer_known, and RD or WR since the ACT). The order of a rank
  // gives each bank its place, 0 for the newest, by its last ACT, RD or WR.
  pd_bank_st_e [Banks-1:0]          state_q;
  pd_held_t [Banks-1:0]             closer_q;
  pd_pkg::pd_cmd_e [Banks-1:0]      closer_cmd_q;
  pd_pkg::pd_row_t [Banks-1:0]      row_q;
  pd_held_t [Banks-1:0]             act_q;
  pd_held_t [Banks-1:0]             rd_q;
  pd_held_t [Banks-1:0]             wr_q;
  order_t [Ranks-1:0]               act_order_q;
  order_t [Ranks-1:0]               rd_order_q;
  order_t [Ranks-1:0]               wr_order_q;

  // which of two banks is newer, from their places
  function automatic age_t newer_of(order_t order);
    age_t newer;
    for (int unsigned a = 0; a < BanksPerRank; a++) begin
      for (int unsigned b = 0; b < BanksPerRank; b++) begin
        newer[a][b] = order[a] < order[b];
      end
    end
    return newer;
  endfunction

  age_t [Ranks-1:0] act_newer;
  age_t [Ranks-1:0] rd_newer;
  age_t [Ranks-1:0] wr_newer;

  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      act_newer[r] = newer_of(act_order_q[r]);
      rd_newer[r]  = newer_of(rd_order_q[r]);
      wr_newer[r]  = newer_of(wr_order_q[r]);
    end
  end

  // lane targets
  logic [Lanes-1:0][BankWidth-1:0] lane_bank;
  logic [Lanes-1:0][Lanes-1:0]     same_bank;

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      lane_bank[j] = BankWidth'(lanes_i[j].bg * Cfg.NumBanksPerGroup + lanes_i[j].bank);
    end
    for (int unsigned j = 0; j < Lanes; j++) begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        same_bank[j][k] = lanes_i[j].rank == lanes_i[k].rank && lane_bank[j] == lane_bank[k];
      end
    end
  end

  // helpers take whole structs and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic covers(pd_cmd_dec_t lane_dec, pd_pkg::pd_lane_t lane,
                                  int unsigned rank, int unsigned bank);
    logic same_rank;
    same_rank = lane.rank == pd_pkg::pd_rank_t'(rank);
    return same_rank && (lane_dec.all_banks ||
                         (lane_dec.index_banks &&
                          lane.bank == pd_pkg::pd_bank_t'(bank % Cfg.NumBanksPerGroup)) ||
                         (!lane_dec.all_banks && !lane_dec.index_banks &&
                          lane.bg == pd_pkg::pd_bg_t'(bank / Cfg.NumBanksPerGroup) &&
                          lane.bank == pd_pkg::pd_bank_t'(bank % Cfg.NumBanksPerGroup)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // one-hot of the newest bank in a set
  function automatic bank_mask_t newest_bank(bank_mask_t set, age_t newer);
    bank_mask_t sel;
    for (int unsigned i = 0; i < BanksPerRank; i++) begin
      sel[i] = set[i];
      for (int unsigned j = 0; j < BanksPerRank; j++) begin
        if (j != i && set[j] && !newer[i][j]) begin
          sel[i] = 1'b0;
        end
      end
    end
    return sel;
  endfunction

  // bank state seen by each lane, in lane order
  pd_bank_st_e [Lanes:0][Banks-1:0]                   state_v;
  logic [Lanes:0][Banks-1:0]                          closer_known_v;
  logic [Lanes:0][Banks-1:0][LaneSrcWidth-1:0]        closer_src_v;
  logic [Lanes:0][Banks-1:0]                          rd_seen_v;
  logic [Lanes:0][Banks-1:0]                          wr_seen_v;

  always_comb begin
    pd_bank_st_e [Banks-1:0]                   state;
    logic [Banks-1:0]                          closer_known;
    logic [Banks-1:0][LaneSrcWidth-1:0]        closer_src;
    logic [Banks-1:0]                          rd_seen;
    logic [Banks-1:0]                          wr_seen;

    for (int unsigned i = 0; i < Banks; i++) begin
      state[i]        = barrier_i.clear ? BANK_UNKNOWN : state_q[i];
      closer_known[i] = closer_q[i].known && !barrier_i.clear;
      rd_seen[i]      = rd_q[i].known;
      wr_seen[i]      = wr_q[i].known;
    end
    closer_src = '0;
    for (int unsigned j = 0; j <= Lanes; j++) begin
      // lane j-1
      if (j > 0) begin
        for (int unsigned i = 0; i < Banks; i++) begin
          if (dec_i[j-1].valid && covers(dec_i[j-1], lanes_i[j-1], i / BanksPerRank,
                                         i % BanksPerRank)) begin
            if (dec_i[j-1].act) begin
              state[i]   = BANK_OPEN;
              rd_seen[i] = 1'b0;
              wr_seen[i] = 1'b0;
            end else if (dec_i[j-1].cas) begin
              if (dec_i[j-1].ap && state[i] != BANK_CLOSED) begin
                state[i]        = BANK_CLOSED;
                closer_known[i] = 1'b1;
                closer_src[i]   = LaneSrcWidth'(j);
              end else if (!dec_i[j-1].ap && state[i] == BANK_OPEN) begin
                rd_seen[i] = rd_seen[i] || dec_i[j-1].rd;
                wr_seen[i] = wr_seen[i] || dec_i[j-1].wr;
              end
            end else if (dec_i[j-1].pre) begin
              // a precharge of a bank whose state is unknown closes it, but
              // whether it was the closer stays unknown
              if (state[i] == BANK_OPEN) begin
                closer_known[i] = 1'b1;
                closer_src[i]   = LaneSrcWidth'(j);
              end else if (state[i] == BANK_UNKNOWN) begin
                closer_known[i] = 1'b0;
              end
              state[i] = BANK_CLOSED;
            end
          end
        end
      end
      // drop barrier before lane j
      for (int unsigned i = 0; i < Banks; i++) begin
        if (drop_at(barrier_i, i / BanksPerRank, j)) begin
          state[i]        = BANK_UNKNOWN;
          closer_known[i] = 1'b0;
        end
      end
      state_v[j]        = state;
      closer_known_v[j] = closer_known;
      closer_src_v[j]   = closer_src;
      rd_seen_v[j]      = rd_seen;
      wr_seen_v[j]      = wr_seen;
    end
  end

  // per-lane views
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      int unsigned rank;
      int unsigned index;
      pd_hit_t hit;
      logic tbl_ok;
      logic [Lanes-1:0] act_mask;
      logic [Lanes-1:0] rd_mask;
      logic [Lanes-1:0] wr_mask;
      logic [LaneSrcWidth:0] pick;
      bank_mask_t covered;
      bank_mask_t open_set;
      bank_mask_t rd_set;
      bank_mask_t wr_set;
      bank_mask_t sel;
      logic unknown_any;
      logic [LaneSrcWidth-1:0] src;
      // the lane's rank, taken with constant indices
      pd_bank_st_e [BanksPerRank-1:0]                 rank_state;
      logic [BanksPerRank-1:0]                        rank_rd_seen;
      logic [BanksPerRank-1:0]                        rank_wr_seen;
      logic [BanksPerRank-1:0]                        rank_closer_known;
      logic [BanksPerRank-1:0][LaneSrcWidth-1:0]      rank_closer_src;
      pd_held_t [BanksPerRank-1:0]                    rank_act;
      pd_held_t [BanksPerRank-1:0]                    rank_rd;
      pd_held_t [BanksPerRank-1:0]                    rank_wr;
      pd_held_t [BanksPerRank-1:0]                    rank_closer;
      pd_pkg::pd_cmd_e [BanksPerRank-1:0]             rank_closer_cmd;
      pd_pkg::pd_row_t [BanksPerRank-1:0]             rank_row;
      age_t                                           rank_act_newer;
      age_t                                           rank_rd_newer;
      age_t                                           rank_wr_newer;

      // dec_i is only valid inside the build; the guards keep other lanes in range
      rank   = int'(lanes_i[k].rank) < Ranks ? int'(lanes_i[k].rank) : 0;
      index  = int'(lane_bank[k]) < BanksPerRank ? int'(lane_bank[k]) : 0;
      hit    = drop_hit(barrier_i, rank);
      pick   = '0;
      sel    = '0;
      src    = '0;
      rank_state        = '{default: BANK_UNKNOWN};
      rank_rd_seen      = '0;
      rank_wr_seen      = '0;
      rank_closer_known = '0;
      rank_closer_src   = '0;
      rank_act          = '0;
      rank_rd           = '0;
      rank_wr           = '0;
      rank_closer       = '0;
      rank_closer_cmd   = '{default: pd_pkg::CMD_NONE};
      rank_row          = '0;
      rank_act_newer    = '0;
      rank_rd_newer     = '0;
      rank_wr_newer     = '0;
      for (int unsigned r = 0; r < Ranks; r++) begin
        if (r == rank) begin
          rank_act_newer = act_newer[r];
          rank_rd_newer  = rd_newer[r];
          rank_wr_newer  = wr_newer[r];
          for (int unsigned b = 0; b < BanksPerRank; b++) begin
            rank_state[b]        = state_v[k][r*BanksPerRank+b];
            rank_rd_seen[b]      = rd_seen_v[k][r*BanksPerRank+b];
            rank_wr_seen[b]      = wr_seen_v[k][r*BanksPerRank+b];
            rank_closer_known[b] = closer_known_v[k][r*BanksPerRank+b];
            rank_closer_src[b]   = closer_src_v[k][r*BanksPerRank+b];
            rank_act[b]          = act_q[r*BanksPerRank+b];
            rank_rd[b]           = rd_q[r*BanksPerRank+b];
            rank_wr[b]           = wr_q[r*BanksPerRank+b];
            rank_closer[b]       = closer_q[r*BanksPerRank+b];
            rank_closer_cmd[b]   = closer_cmd_q[r*BanksPerRank+b];
            rank_row[b]          = row_q[r*BanksPerRank+b];
          end
        end
      end
      tbl_ok = table_usable(barrier_i, hit, k);

      bank_ref_o[k]   = '0;
      close_ref_o[k]  = '0;
      rd_ref_o[k]     = '0;
      wr_ref_o[k]     = '0;
      act_open_o[k]   = CHK_NONE;
      cas_closed_o[k] = CHK_NONE;
      row_known_o[k]  = 1'b0;
      row_o[k]        = '0;

      // covered banks of this rank as the lane sees them
      unknown_any = 1'b0;
      for (int unsigned b = 0; b < BanksPerRank; b++) begin
        covered[b]  = covers(dec_i[k], lanes_i[k], rank, b);
        open_set[b] = covered[b] && rank_state[b] == BANK_OPEN;
        rd_set[b]   = open_set[b] && rank_rd_seen[b];
        wr_set[b]   = open_set[b] && rank_wr_seen[b];
        unknown_any = unknown_any || (covered[b] && rank_state[b] == BANK_UNKNOWN);
      end

      // earlier lanes of the same clock
      for (int unsigned j = 0; j < Lanes; j++) begin
        logic usable;
        logic in_rank;
        usable      = lane_usable(hit, j, k);
        in_rank     = lanes_i[j].rank == lanes_i[k].rank;
        act_mask[j] = usable && dec_i[j].act && in_rank;
        rd_mask[j]  = usable && dec_i[j].rd && in_rank;
        wr_mask[j]  = usable && dec_i[j].wr && in_rank;
      end

      if (dec_i[k].act || dec_i[k].cas) begin
        // the bank's last ACT
        pick = newest(act_mask & same_bank[k][Lanes-1:0]);
        bank_ref_o[k].bg   = lanes_i[k].bg;
        bank_ref_o[k].bank = lanes_i[k].bank;
        bank_ref_o[k].cmd  = pd_pkg::CMD_ACT;
        if (pick[LaneSrcWidth]) begin
          bank_ref_o[k].st    = CHK_CHECK;
          bank_ref_o[k].stamp = stamp_of(itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
        end else if (tbl_ok && rank_act[index].known) begin
          bank_ref_o[k].st    = CHK_CHECK;
          bank_ref_o[k].stale = rank_act[index].stale;
          bank_ref_o[k].stamp = rank_act[index].stamp;
        end else begin
          bank_ref_o[k].st = CHK_SKIP;
        end

        // the command that closed the bank
        src = rank_closer_src[index];
        close_ref_o[k].bg   = lanes_i[k].bg;
        close_ref_o[k].bank = lanes_i[k].bank;
        if (src == '0) begin
          close_ref_o[k].stale = rank_closer[index].stale;
          close_ref_o[k].stamp = rank_closer[index].stamp;
          close_ref_o[k].cmd   = rank_closer_cmd[index];
        end else begin
          close_ref_o[k].stamp = stamp_of(itime_at(lanes_i, src - 1'b1));
          close_ref_o[k].cmd   = cmd_at(lanes_i, src - 1'b1);
        end
        case (rank_state[index])
          BANK_OPEN:   close_ref_o[k].st = CHK_NONE;
          BANK_CLOSED: close_ref_o[k].st = rank_closer_known[index] ? CHK_CHECK : CHK_SKIP;
          default:     close_ref_o[k].st = CHK_SKIP;
        endcase
        // an unknown closer counts as one skipped tRP check
        if (close_ref_o[k].st != CHK_CHECK) begin
          close_ref_o[k].cmd = pd_pkg::CMD_NONE;
        end

        if (dec_i[k].act) begin
          case (rank_state[index])
            BANK_OPEN:   act_open_o[k] = CHK_CHECK;
            BANK_CLOSED: act_open_o[k] = CHK_NONE;
            default:     act_open_o[k] = CHK_SKIP;
          endcase
        end else begin
          cas_closed_o[k] = close_ref_o[k].st;
          if (rank_state[index] == BANK_OPEN) begin
            row_known_o[k] = 1'b1;
            row_o[k]       = pick[LaneSrcWidth] ? addr_at(lanes_i, pick[LaneSrcWidth-1:0]) : rank_row[index];
          end
        end
      end else if (dec_i[k].valid && (dec_i[k].pre || dec_i[k].all_banks || dec_i[k].index_banks)) begin
        // newest ACT of a covered open bank
        pick = newest(act_mask & lane_in_set(open_set));
        sel  = newest_bank(open_set, rank_act_newer);
        bank_ref_o[k]     = select_ref(pick, sel, open_set, unknown_any, rank_act);
        bank_ref_o[k].cmd = pd_pkg::CMD_ACT;
        if (dec_i[k].pre) begin
          pick = newest(rd_mask & lane_in_set(rd_set));
          sel  = newest_bank(rd_set, rank_rd_newer);
          rd_ref_o[k]     = select_ref(pick, sel, rd_set, unknown_any, rank_rd);
          rd_ref_o[k].cmd = pd_pkg::CMD_RD;
          pick = newest(wr_mask & lane_in_set(wr_set));
          sel  = newest_bank(wr_set, rank_wr_newer);
          wr_ref_o[k]     = select_ref(pick, sel, wr_set, unknown_any, rank_wr);
          wr_ref_o[k].cmd = pd_pkg::CMD_WR;
        end
      end
    end
  end

  // lanes whose bank is in a set of the rank of lane k
  function automatic logic [Lanes-1:0] lane_in_set(bank_mask_t set);
    logic [Lanes-1:0] mask;
    for (int unsigned j = 0; j < Lanes; j++) begin
      mask[j] = int'(lane_bank[j]) < BanksPerRank && set[lane_bank[j]];
    end
    return mask;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pd_ref_t select_ref(logic [LaneSrcWidth:0] pick, bank_mask_t sel,
                                         bank_mask_t set, logic unknown_any,
                                         pd_held_t [BanksPerRank-1:0] times);
    pd_ref_t result;
    pd_held_t held;
    result = '0;
    held   = '0;
    if (unknown_any) begin
      result.st = CHK_SKIP;
    end else if (pick[LaneSrcWidth]) begin
      result.st    = CHK_CHECK;
      result.stamp = stamp_of(itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
      result.bg    = place_at(lanes_i, pick[LaneSrcWidth-1:0])[4:2];
      result.bank  = place_at(lanes_i, pick[LaneSrcWidth-1:0])[1:0];
    end else if (|set) begin
      // sel is one-hot, so the bank's place is ORed rather than chosen in order
      result.st = CHK_CHECK;
      for (int unsigned b = 0; b < BanksPerRank; b++) begin
        if (sel[b]) begin
          held        = held | times[b];
          result.bg   = result.bg | pd_pkg::pd_bg_t'(b / Cfg.NumBanksPerGroup);
          result.bank = result.bank | pd_pkg::pd_bank_t'(b % Cfg.NumBanksPerGroup);
        end
      end
      result.stale = held.stale;
      result.stamp = held.stamp;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // end of clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '{default: BANK_UNKNOWN};
      closer_q     <= '0;
      closer_cmd_q <= '{default: pd_pkg::CMD_NONE};
      row_q        <= '0;
      act_q        <= '0;
      rd_q         <= '0;
      wr_q         <= '0;
      for (int unsigned r = 0; r < Ranks; r++) begin
        for (int unsigned b = 0; b < BanksPerRank; b++) begin
          act_order_q[r][b] <= BankWidth'(b);
          rd_order_q[r][b]  <= BankWidth'(b);
          wr_order_q[r][b]  <= BankWidth'(b);
        end
      end
    end else begin
      for (int unsigned i = 0; i < Banks; i++) begin
        pd_hit_t hit;
        logic [Lanes-1:0] act_lanes;
        logic [Lanes-1:0] rd_lanes;
        logic [Lanes-1:0] wr_lanes;
        logic [LaneSrcWidth:0] pick;
        logic [LaneSrcWidth-1:0] src;
        pd_held_t closer;
        pd_held_t act;
        pd_held_t rd;
        pd_held_t wr;

        hit = drop_hit(barrier_i, i / BanksPerRank);
        for (int unsigned j = 0; j < Lanes; j++) begin
          logic target;
          target      = dec_i[j].valid && !dec_i[j].all_banks && !dec_i[j].index_banks &&
                        covers(dec_i[j], lanes_i[j], i / BanksPerRank, i % BanksPerRank);
          act_lanes[j] = target && dec_i[j].act;
          rd_lanes[j]  = target && dec_i[j].rd;
          wr_lanes[j]  = target && dec_i[j].wr;
        end

        state_q[i] <= state_v[Lanes][i];
        closer       = closer_q[i];
        closer.known = closer_known_v[Lanes][i];
        src = closer_src_v[Lanes][i];
        if (src != '0) begin
          closer          = held_at(closer.known, itime_at(lanes_i, src - 1'b1));
          closer_cmd_q[i] <= cmd_at(lanes_i, src - 1'b1);
        end
        closer_q[i] <= swept(closer, sweep_i, epoch_i);

        act  = act_q[i];
        pick = newest(act_lanes);
        if (pick[LaneSrcWidth]) begin
          act      = held_at(1'b0, itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
          row_q[i] <= addr_at(lanes_i, pick[LaneSrcWidth-1:0]);
        end
        act.known = (pick[LaneSrcWidth] &&
                     lane_survives(hit, int'(pick[LaneSrcWidth-1:0]))) ||
                    (act_q[i].known && !marked(barrier_i, hit));
        act_q[i] <= swept(act, sweep_i, epoch_i);

        rd   = rd_q[i];
        pick = newest(rd_lanes);
        if (pick[LaneSrcWidth]) begin
          rd = held_at(1'b0, itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
        end
        rd.known = rd_seen_v[Lanes][i];
        rd_q[i] <= swept(rd, sweep_i, epoch_i);

        wr   = wr_q[i];
        pick = newest(wr_lanes);
        if (pick[LaneSrcWidth]) begin
          wr = held_at(1'b0, itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
        end
        wr.known = wr_seen_v[Lanes][i];
        wr_q[i] <= swept(wr, sweep_i, epoch_i);
      end

      for (int unsigned r = 0; r < Ranks; r++) begin
        act_order_q[r] <= order_update(act_order_q[r], pd_pkg::pd_rank_t'(r), 2'd0);
        rd_order_q[r]  <= order_update(rd_order_q[r], pd_pkg::pd_rank_t'(r), 2'd1);
        wr_order_q[r]  <= order_update(wr_order_q[r], pd_pkg::pd_rank_t'(r), 2'd2);
      end
    end
  end

  // The banks written this clock take places 0 up, the newest first, and
  // every other bank moves down by the written banks that were behind it.
  function automatic order_t order_update(order_t order, pd_pkg::pd_rank_t rank, logic [1:0] kind);
    order_t result;
    logic [Lanes-1:0] hit;
    logic [Lanes-1:0] last;
    logic [Lanes-1:0][BankWidth-1:0] place;
    for (int unsigned j = 0; j < Lanes; j++) begin
      logic kind_hit;
      kind_hit = (kind == 2'd0) ? dec_i[j].act : (kind == 2'd1) ? dec_i[j].rd : dec_i[j].wr;
      hit[j]   = kind_hit && lanes_i[j].rank == rank && int'(lane_bank[j]) < BanksPerRank;
      place[j] = '0;
      for (int unsigned b = 0; b < BanksPerRank; b++) begin
        if (int'(lane_bank[j]) == b) begin
          place[j] = order[b];
        end
      end
    end
    for (int unsigned j = 0; j < Lanes; j++) begin
      last[j] = hit[j];
      for (int unsigned n = j + 1; n < Lanes; n++) begin
        if (hit[n] && lane_bank[n] == lane_bank[j]) begin
          last[j] = 1'b0;
        end
      end
    end
    for (int unsigned b = 0; b < BanksPerRank; b++) begin
      logic written;
      logic [BankWidth-1:0] ahead;
      logic [BankWidth-1:0] behind;
      written = 1'b0;
      ahead   = '0;
      behind  = '0;
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (last[j] && int'(lane_bank[j]) == b) begin
          written = 1'b1;
          ahead   = '0;
        end else if (last[j]) begin
          ahead = ahead + 1'b1;
        end
        if (last[j] && place[j] > order[b]) begin
          behind = behind + 1'b1;
        end
      end
      result[b] = written ? ahead : order[b] + behind;
    end
    return result;
  endfunction

`ifndef SYNTHESIS
  // every order holds each place once, so the newest bank of a set is unique
  function automatic logic order_distinct(order_t order);
    for (int unsigned a = 0; a < BanksPerRank; a++) begin
      for (int unsigned b = a + 1; b < BanksPerRank; b++) begin
        if (order[a] == order[b]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  for (genvar r = 0; r < Ranks; r++) begin : g_order_assert
    ap_orders_distinct: assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_distinct(act_order_q[r]) && order_distinct(rd_order_q[r]) &&
      order_distinct(wr_order_q[r]));
  end
`endif

endmodule
