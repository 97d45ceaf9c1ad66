module pd_rank_table #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic                                                         clk_i,
  input  logic                                                         rst_ni,
  input  pd_pkg::pd_lanes_t                                            lanes_i,
  input  pd_chk_pkg::pd_cmd_dec_t [pd_pkg::NumLanes-1:0]               dec_i,
  input  pd_chk_pkg::pd_barrier_t                                      barrier_i,
  input  logic                                                         sweep_i,
  input  pd_chk_pkg::pd_epoch_t                                        epoch_i,
  output pd_chk_pkg::pd_ref_t [pd_pkg::NumLanes-1:0][pd_chk_pkg::NumSlots-1:0] slot_o,
  output pd_chk_pkg::pd_chk_st_e [pd_pkg::NumLanes-1:0][pd_chk_pkg::NumLegal-1:0] legal_o,
  output logic [pd_pkg::NumLanes-1:0]                                  refresh_done_o,
  output logic [pd_pkg::NumLanes-1:0]                                  refresh_unknown_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes   = pd_pkg::NumLanes;
  localparam int unsigned Ranks   = Cfg.NumRanks;
  localparam int unsigned Groups  = Cfg.NumBankGroups;
  localparam int unsigned Indexes = Cfg.NumBanksPerGroup;

  // rank fields, one per kind of reference command
  typedef enum int unsigned {
    F_PRE   = 0,
    F_REFAB = 1,
    F_RFMAB = 2,
    F_MRW   = 3,
    F_MRR   = 4,
    F_PDX   = 5,
    F_PDE   = 6,
    F_SRX   = 7,
    F_SRE   = 8,
    F_EXIT  = 9,
    F_REFSB = 10
  } rank_field_e;
  localparam int unsigned RankFields = 11;

  typedef enum int unsigned {
    K_ACT = 0,
    K_RD  = 1,
    K_WR  = 2
  } kind_e;
  localparam int unsigned Kinds = 3;

  typedef struct packed {
    pd_held_t        last;
    pd_pkg::pd_cmd_e cmd;
  } entry_t;

  // the latest of a scope and the latest with another key than that one
  typedef struct packed {
    pd_held_t   last;
    logic [3:0] key;
    pd_held_t   second;
  } pair_t;

  entry_t [RankFields-1:0][Ranks-1:0]    rank_q;
  pair_t [Ranks-1:0]                     refsb_pair_q;
  entry_t [1:0][Ranks-1:0][Indexes-1:0]  index_q;
  entry_t [Kinds-1:0][Ranks-1:0][Groups-1:0] group_q;
  pair_t [Kinds-1:0][Ranks-1:0]          pair_q;
  pd_held_t [Ranks-1:0][3:0]             faw_q;
  pd_power_e [Ranks-1:0]                 power_q;
  logic [Ranks-1:0]                      set_known_q;
  logic [Ranks-1:0][Indexes-1:0]         set_q;

  // lane predicates
  logic [RankFields-1:0][Lanes-1:0] rank_hit;
  logic [Kinds-1:0][Lanes-1:0]      kind_hit;
  logic [Lanes-1:0]                 any_hit;

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      rank_hit[F_PRE][j]   = dec_i[j].pre;
      rank_hit[F_REFAB][j] = dec_i[j].refab;
      rank_hit[F_RFMAB][j] = dec_i[j].rfmab;
      rank_hit[F_MRW][j]   = dec_i[j].mrw;
      rank_hit[F_MRR][j]   = dec_i[j].mrr;
      rank_hit[F_PDX][j]   = dec_i[j].pdx;
      rank_hit[F_PDE][j]   = dec_i[j].pde;
      rank_hit[F_SRX][j]   = dec_i[j].srx;
      rank_hit[F_SRE][j]   = dec_i[j].sre;
      rank_hit[F_EXIT][j]  = dec_i[j].srx || dec_i[j].pdx;
      rank_hit[F_REFSB][j] = dec_i[j].refsb;
      kind_hit[K_ACT][j]   = dec_i[j].act;
      kind_hit[K_RD][j]    = dec_i[j].rd;
      kind_hit[K_WR][j]    = dec_i[j].wr;
      any_hit[j]           = dec_i[j].valid;
    end
  end

  // helpers take whole structs and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  function automatic int unsigned rank_of(int unsigned j);
    logic [8:0] place;
    place = place_at(lanes_i, LaneSrcWidth'(j));
    return int'(place[8:5]) < Ranks ? int'(place[8:5]) : 0;
  endfunction

  function automatic int unsigned group_of(int unsigned j);
    logic [8:0] place;
    place = place_at(lanes_i, LaneSrcWidth'(j));
    return int'(place[4:2]) < Groups ? int'(place[4:2]) : 0;
  endfunction

  function automatic int unsigned index_of(int unsigned j);
    logic [8:0] place;
    place = place_at(lanes_i, LaneSrcWidth'(j));
    return int'(place[1:0]) < Indexes ? int'(place[1:0]) : 0;
  endfunction

  // latest earlier lane in `mask`, else the table entry
  function automatic pd_ref_t read_entry(logic [Lanes-1:0] mask, entry_t entry, logic table_ok,
                                         int unsigned k);
    pd_ref_t result;
    logic [LaneSrcWidth:0] pick;
    pick         = newest(mask);
    result       = '0;
    result.bg    = place_at(lanes_i, LaneSrcWidth'(k))[4:2];
    result.bank  = place_at(lanes_i, LaneSrcWidth'(k))[1:0];
    if (pick[LaneSrcWidth]) begin
      result.st    = CHK_CHECK;
      result.stamp = stamp_of(itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
      result.cmd   = cmd_at(lanes_i, pick[LaneSrcWidth-1:0]);
    end else if (table_ok && entry.last.known) begin
      result.st    = CHK_CHECK;
      result.stale = entry.last.stale;
      result.stamp = entry.last.stamp;
      result.cmd   = entry.cmd;
    end else begin
      result.st = CHK_SKIP;
    end
    return result;
  endfunction

  // latest earlier lane of a kind whose key differs, else the table pair
  function automatic pd_ref_t read_pair(logic [Lanes-1:0] mask, pair_t pair, logic table_ok,
                                        logic [3:0] key, int unsigned k, pd_pkg::pd_cmd_e cmd);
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
    end else if (table_ok && pair.last.known && pair.key != key) begin
      result.st    = CHK_CHECK;
      result.stale = pair.last.stale;
      result.stamp = pair.last.stamp;
    end else if (table_ok && pair.last.known && pair.second.known) begin
      result.st    = CHK_CHECK;
      result.stale = pair.second.stale;
      result.stamp = pair.second.stamp;
    end
    return result;
  endfunction

  // the n-th newest lane of a mask (n = 0 is the newest), {found, index}
  function automatic logic [LaneSrcWidth:0] nth_newest(logic [Lanes-1:0] mask, int unsigned n);
    logic [LaneSrcWidth:0] result;
    int unsigned seen;
    result = '0;
    seen   = 0;
    for (int j = Lanes - 1; j >= 0; j--) begin
      if (mask[j]) begin
        if (seen == n) begin
          result = {1'b1, LaneSrcWidth'(j)};
        end
        seen++;
      end
    end
    return result;
  endfunction

  function automatic pd_cmd_dec_t dec_at(logic [LaneSrcWidth-1:0] index);
    pd_cmd_dec_t result;
    result = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (index == LaneSrcWidth'(j)) begin
        result = dec_i[j];
      end
    end
    return result;
  endfunction

  // the table's entry of the fourth newest ACT when `count` newer ones came in this clock
  function automatic pd_held_t faw_entry(int unsigned rank, logic [LaneSrcWidth-1:0] count);
    pd_held_t result;
    result = '0;
    for (int unsigned r = 0; r < Ranks; r++) begin
      for (int unsigned n = 0; n < 4; n++) begin
        if (r == rank && int'(count) == 3 - n) begin
          result = faw_q[r][n];
        end
      end
    end
    return result;
  endfunction

  function automatic pd_power_e power_after(pd_cmd_dec_t dec);
    if (dec.sre) begin
      return POWER_SELF;
    end else if (dec.pde) begin
      return POWER_DOWN;
    end
    return POWER_ACTIVE;
  endfunction

  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // refresh set seen by each lane, which drops reach only through known
  logic [Lanes:0][Ranks-1:0]              set_known_v;
  logic [Lanes:0][Ranks-1:0][Indexes-1:0] set_v;

  always_comb begin
    logic [Ranks-1:0]              known;
    logic [Ranks-1:0][Indexes-1:0] set;
    known = barrier_i.clear ? '0 : set_known_q;
    set   = set_q;
    for (int unsigned j = 0; j <= Lanes; j++) begin
      if (j > 0) begin
        for (int unsigned r = 0; r < Ranks; r++) begin
          if (rank_of(j-1) == r) begin
            if (dec_i[j-1].refab) begin
              known[r] = 1'b1;
              set[r]   = '0;
            end else if (dec_i[j-1].refsb) begin
              set[r][index_of(j-1)] = 1'b1;
              if (&set[r]) begin
                set[r] = '0;
              end
            end
          end
        end
      end
      for (int unsigned r = 0; r < Ranks; r++) begin
        if (drop_at(barrier_i, r, j)) begin
          known[r] = 1'b0;
        end
      end
      set_known_v[j] = known;
      set_v[j]       = set;
    end
  end

  // per-lane references
  always_comb begin
    slot_o            = '0;
    for (int unsigned k = 0; k < Lanes; k++) begin
      legal_o[k] = {NumLegal{CHK_NONE}};
    end
    refresh_done_o    = '0;
    refresh_unknown_o = '0;
    for (int unsigned k = 0; k < Lanes; k++) begin
      int unsigned rank;
      int unsigned group;
      int unsigned index;
      pd_hit_t hit;
      logic table_ok;
      logic [Lanes-1:0] usable;
      logic [Lanes-1:0] same_rank;
      logic [Lanes-1:0] same_group;
      logic [Lanes-1:0] same_index;
      pd_ref_t [RankFields-1:0] field;
      pd_ref_t [Kinds-1:0] group_ref;
      pd_ref_t [Kinds-1:0] other_ref;
      pd_ref_t sb_ref;
      pd_ref_t rfmsb_ref;
      pd_ref_t faw_ref;
      pd_ref_t power_ref;
      pd_power_e power;
      logic [LaneSrcWidth:0] pick;
      logic [LaneSrcWidth-1:0] count;

      rank     = rank_of(k);
      group    = group_of(k);
      index    = index_of(k);
      hit      = drop_hit(barrier_i, rank);
      table_ok = table_usable(barrier_i, hit, k);
      for (int unsigned j = 0; j < Lanes; j++) begin
        usable[j]       = lane_usable(hit, j, k);
        same_rank[j]    = lanes_i[j].rank == lanes_i[k].rank;
        same_group[j]   = same_rank[j] && lanes_i[j].bg == lanes_i[k].bg;
        same_index[j]   = same_rank[j] && lanes_i[j].bank == lanes_i[k].bank;
      end

      for (int unsigned f = 0; f < RankFields; f++) begin
        field[f] = read_entry(usable & same_rank & rank_hit[f], rank_q[f][rank], table_ok, k);
      end
      for (int unsigned t = 0; t < Kinds; t++) begin
        group_ref[t] = read_entry(usable & same_group & kind_hit[t], group_q[t][rank][group],
                                  table_ok, k);
        other_ref[t] = read_pair(usable & same_rank & ~same_group & kind_hit[t], pair_q[t][rank],
                                 table_ok, 4'(group), k, t == K_ACT ? pd_pkg::CMD_ACT :
                                 t == K_RD ? pd_pkg::CMD_RD : pd_pkg::CMD_WR);
        group_ref[t].cmd = t == K_ACT ? pd_pkg::CMD_ACT : t == K_RD ? pd_pkg::CMD_RD
                                                                    : pd_pkg::CMD_WR;
      end
      sb_ref    = read_entry(usable & same_index & rank_hit[F_REFSB], index_q[0][rank][index],
                             table_ok, k);
      rfmsb_ref = read_entry(usable & same_index & rfmsb_lanes(), index_q[1][rank][index],
                             table_ok, k);

      // fourth most recent ACT of the rank
      count   = count_ones(usable & same_rank & kind_hit[K_ACT]);
      faw_ref = '0;
      faw_ref.bg   = lanes_i[k].bg;
      faw_ref.bank = lanes_i[k].bank;
      faw_ref.cmd  = pd_pkg::CMD_ACT;
      if (count >= 3'd4) begin
        pick          = nth_newest(usable & same_rank & kind_hit[K_ACT], 3);
        faw_ref.st    = CHK_CHECK;
        faw_ref.stamp = stamp_of(itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
      end else if (table_ok && faw_entry(rank, count).known) begin
        faw_ref.st    = CHK_CHECK;
        faw_ref.stale = faw_entry(rank, count).stale;
        faw_ref.stamp = faw_entry(rank, count).stamp;
      end else begin
        faw_ref.st = CHK_SKIP;
      end

      // power state
      pick = newest(usable & same_rank & any_hit);
      if (pick[LaneSrcWidth]) begin
        power = power_after(dec_at(pick[LaneSrcWidth-1:0]));
      end else if (table_ok) begin
        power = power_q[rank];
      end else begin
        power = POWER_UNKNOWN;
      end
      power_ref = power == POWER_SELF ? field[F_SRE] : field[F_PDE];
      case (power)
        POWER_SELF, POWER_DOWN: power_ref.st = CHK_CHECK;
        POWER_ACTIVE:           power_ref.st = CHK_NONE;
        default:                power_ref.st = CHK_SKIP;
      endcase

      // slots
      slot_o[k] = '0;
      if (dec_i[k].act) begin
        slot_o[k][2] = group_ref[K_ACT];
        slot_o[k][3] = other_ref[K_ACT];
        slot_o[k][4] = faw_ref;
        slot_o[k][5] = sb_ref;
        // the latest REFsb of the rank to another bank index
        slot_o[k][6] = read_pair(usable & same_rank & ~same_index & rank_hit[F_REFSB],
                                 refsb_pair_q[rank], table_ok, 4'(index), k, pd_pkg::CMD_REFSB);
        slot_o[k][7] = rfmsb_ref;
      end else if (dec_i[k].rd) begin
        slot_o[k][2] = group_ref[K_RD];
        slot_o[k][3] = other_ref[K_RD];
        slot_o[k][4] = group_ref[K_WR];
        slot_o[k][5] = other_ref[K_WR];
      end else if (dec_i[k].wr) begin
        slot_o[k][2] = group_ref[K_WR];
        slot_o[k][3] = other_ref[K_WR];
        slot_o[k][4] = read_entry(usable & same_rank & kind_hit[K_RD],
                                  pair_entry(pair_q[K_RD][rank]), table_ok, k);
        slot_o[k][4].cmd = pd_pkg::CMD_RD;
      end else if (dec_i[k].pre) begin
        slot_o[k][4] = field[F_PRE];
      end else if (dec_i[k].refsb) begin
        slot_o[k][2] = sb_ref;
        slot_o[k][6] = field[F_REFSB];
      end else if (dec_i[k].srx) begin
        slot_o[k][SlotClose] = field[F_EXIT];
        slot_o[k][2]         = field[F_SRE];
      end else if (dec_i[k].pdx) begin
        slot_o[k][SlotClose] = field[F_EXIT];
        slot_o[k][2]         = field[F_PDE];
      end
      if (dec_i[k].valid) begin
        slot_o[k][SlotRefab] = field[F_REFAB];
        slot_o[k][SlotRfmab] = field[F_RFMAB];
        slot_o[k][SlotMrw]   = field[F_MRW];
        slot_o[k][SlotMrr]   = field[F_MRR];
        slot_o[k][SlotPdx]   = field[F_PDX];
        slot_o[k][SlotSrx]   = field[F_SRX];
        slot_o[k][SlotPower] = power_ref;
      end

      // legality
      if (dec_i[k].valid) begin
        if (!dec_i[k].srx) begin
          legal_o[k][pd_pkg::R_ILL_SR] = power == POWER_SELF ? CHK_CHECK :
                                         power == POWER_UNKNOWN ? CHK_SKIP : CHK_NONE;
        end
        if (!dec_i[k].pdx) begin
          legal_o[k][pd_pkg::R_ILL_PD] = power == POWER_DOWN ? CHK_CHECK :
                                         power == POWER_UNKNOWN ? CHK_SKIP : CHK_NONE;
        end
        if ((dec_i[k].srx && power != POWER_SELF) || (dec_i[k].pdx && power != POWER_DOWN)) begin
          legal_o[k][pd_pkg::R_ILL_EXIT] = power == POWER_UNKNOWN ? CHK_SKIP : field[F_EXIT].st;
        end
        if (dec_i[k].refsb) begin
          legal_o[k][pd_pkg::R_ILL_REFSB_SET] = !set_known_v[k][rank] ? CHK_SKIP :
                                                set_v[k][rank][index] ? CHK_CHECK : CHK_NONE;
        end
      end

      // refresh completions
      refresh_done_o[k]    = dec_i[k].refab ||
                             (dec_i[k].refsb && set_known_v[k][rank] && !set_v[k][rank][index] &&
                              &(set_v[k][rank] | (Indexes'(1) << index)));
      refresh_unknown_o[k] = dec_i[k].refsb && !set_known_v[k][rank];
    end
  end

  function automatic logic [Lanes-1:0] rfmsb_lanes();
    logic [Lanes-1:0] mask;
    for (int unsigned j = 0; j < Lanes; j++) begin
      mask[j] = dec_i[j].rfmsb;
    end
    return mask;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t pair_entry(pair_t pair);
    entry_t entry;
    entry.last = pair.last;
    entry.cmd  = pd_pkg::CMD_RD;
    return entry;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // end of clock
  pd_ref_t [Kinds-1:0][Ranks-1:0] pair_second;
  pd_ref_t [Ranks-1:0]            refsb_second;

  always_comb begin
    for (int unsigned t = 0; t < Kinds; t++) begin
      for (int unsigned r = 0; r < Ranks; r++) begin
        logic [LaneSrcWidth:0] pick;
        pd_hit_t hit;
        logic [Lanes-1:0] mask;
        logic [Lanes-1:0] usable;
        int unsigned last;
        hit = drop_hit(barrier_i, r);
        for (int unsigned j = 0; j < Lanes; j++) begin
          mask[j] = kind_hit[t][j] && rank_of(j) == r;
        end
        pick = newest(mask);
        last = int'(pick[LaneSrcWidth-1:0]);
        for (int unsigned j = 0; j < Lanes; j++) begin
          usable[j] = lane_usable(hit, j, last) && kind_hit[t][j] && rank_of(j) == r &&
                      lanes_i[j].bg != place_at(lanes_i, LaneSrcWidth'(last))[4:2];
        end
        pair_second[t][r] = read_pair(usable, pair_q[t][r], table_usable(barrier_i, hit, last),
                                      4'(group_of(last)), last, pd_pkg::CMD_NONE);
        if (!pick[LaneSrcWidth]) begin
          pair_second[t][r].st = CHK_NONE;
        end
      end
    end
    for (int unsigned r = 0; r < Ranks; r++) begin
      logic [LaneSrcWidth:0] pick;
      pd_hit_t hit;
      logic [Lanes-1:0] mask;
      logic [Lanes-1:0] usable;
      int unsigned last;
      hit = drop_hit(barrier_i, r);
      for (int unsigned j = 0; j < Lanes; j++) begin
        mask[j] = rank_hit[F_REFSB][j] && rank_of(j) == r;
      end
      pick = newest(mask);
      last = int'(pick[LaneSrcWidth-1:0]);
      for (int unsigned j = 0; j < Lanes; j++) begin
        usable[j] = lane_usable(hit, j, last) && mask[j] &&
                    lanes_i[j].bank != place_at(lanes_i, LaneSrcWidth'(last))[1:0];
      end
      refsb_second[r] = read_pair(usable, refsb_pair_q[r], table_usable(barrier_i, hit, last),
                                  4'(index_of(last)), last, pd_pkg::CMD_NONE);
      if (!pick[LaneSrcWidth]) begin
        refsb_second[r].st = CHK_NONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q        <= '0;
      refsb_pair_q  <= '0;
      index_q       <= '0;
      group_q       <= '0;
      pair_q        <= '0;
      faw_q         <= '0;
      power_q       <= '{default: POWER_UNKNOWN};
      set_known_q   <= '0;
      set_q         <= '0;
    end else begin
      set_known_q <= set_known_v[Lanes];
      set_q       <= set_v[Lanes];

      for (int unsigned r = 0; r < Ranks; r++) begin
        pd_hit_t hit;
        logic gone;
        logic [Lanes-1:0] in_rank;
        logic [Lanes-1:0] acts;
        logic [LaneSrcWidth:0] pick;
        logic [LaneSrcWidth-1:0] count;
        hit  = drop_hit(barrier_i, r);
        gone = marked(barrier_i, hit);
        for (int unsigned j = 0; j < Lanes; j++) begin
          in_rank[j] = rank_of(j) == r;
          acts[j]    = in_rank[j] && kind_hit[K_ACT][j] && lane_survives(hit, j);
        end

        for (int unsigned f = 0; f < RankFields; f++) begin
          rank_q[f][r] <= write_entry(rank_q[f][r], in_rank & rank_hit[f], hit);
        end
        pick = newest(in_rank & rank_hit[F_REFSB]);
        refsb_pair_q[r] <= write_pair(refsb_pair_q[r], pick, refsb_second[r],
                                      4'(index_of(pick[LaneSrcWidth-1:0])), hit, gone);
        for (int unsigned b = 0; b < Indexes; b++) begin
          logic [Lanes-1:0] same_index;
          for (int unsigned j = 0; j < Lanes; j++) begin
            same_index[j] = in_rank[j] && index_of(j) == b;
          end
          index_q[0][r][b] <= write_entry(index_q[0][r][b], same_index & rank_hit[F_REFSB], hit);
          index_q[1][r][b] <= write_entry(index_q[1][r][b], same_index & rfmsb_lanes(), hit);
        end
        for (int unsigned t = 0; t < Kinds; t++) begin
          for (int unsigned g = 0; g < Groups; g++) begin
            logic [Lanes-1:0] same_group;
            for (int unsigned j = 0; j < Lanes; j++) begin
              same_group[j] = in_rank[j] && group_of(j) == g;
            end
            group_q[t][r][g] <= write_entry(group_q[t][r][g], same_group & kind_hit[t], hit);
          end
          pick = newest(in_rank & kind_hit[t]);
          pair_q[t][r] <= write_pair(pair_q[t][r], pick, pair_second[t][r],
                                     4'(group_of(pick[LaneSrcWidth-1:0])), hit, gone);
        end

        // four newest ACTs
        count = count_ones(acts);
        for (int unsigned n = 0; n < 4; n++) begin
          pd_held_t next;
          next = faw_q[r][n];
          if (n < count) begin
            pick = nth_newest(acts, n);
            next = held_at(1'b1, itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
          end else if (gone) begin
            next.known = 1'b0;
          end else begin
            for (int unsigned m = 0; m < n; m++) begin
              if (int'(count) == n - m) begin
                next = faw_q[r][m];
              end
            end
          end
          faw_q[r][n] <= swept(next, sweep_i, epoch_i);
        end

        pick = newest(in_rank & any_hit);
        if (pick[LaneSrcWidth] && lane_survives(hit, int'(pick[LaneSrcWidth-1:0]))) begin
          power_q[r] <= power_after(dec_at(pick[LaneSrcWidth-1:0]));
        end else if (gone) begin
          power_q[r] <= POWER_UNKNOWN;
        end
      end
    end
  end

  function automatic entry_t write_entry(entry_t entry, logic [Lanes-1:0] mask,
                                         pd_hit_t hit);
    entry_t result;
    logic [LaneSrcWidth:0] pick;
    pick   = newest(mask);
    result = entry;
    if (pick[LaneSrcWidth]) begin
      result.last = held_at(lane_survives(hit, int'(pick[LaneSrcWidth-1:0])),
                         itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
      result.cmd  = cmd_at(lanes_i, pick[LaneSrcWidth-1:0]);
    end else if (marked(barrier_i, hit)) begin
      result.last.known = 1'b0;
    end
    result.last = swept(result.last, sweep_i, epoch_i);
    return result;
  endfunction

  // The second keeps the stamp and stale bit it was read with, so a second
  // past the horizon keeps reading as the horizon.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pair_t write_pair(pair_t pair, logic [LaneSrcWidth:0] pick, pd_ref_t second,
                                       logic [3:0] key, pd_hit_t hit, logic gone);
    pair_t result;
    logic survives;
    result   = pair;
    survives = lane_survives(hit, int'(pick[LaneSrcWidth-1:0]));
    if (pick[LaneSrcWidth]) begin
      result.last   = held_at(survives, itime_at(lanes_i, pick[LaneSrcWidth-1:0]));
      result.key    = key;
      result.second = held_of(second.st == CHK_CHECK && survives, second);
    end else if (gone) begin
      result.last.known   = 1'b0;
      result.second.known = 1'b0;
    end
    result.last   = swept(result.last, sweep_i, epoch_i);
    result.second = swept(result.second, sweep_i, epoch_i);
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
