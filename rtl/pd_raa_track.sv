module pd_raa_track #(
  parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
  parameter bit              InputStage = 1'b0
) (
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  input  pd_pkg::pd_lanes_t                                       lanes_i,
  input  pd_chk_pkg::pd_cmd_dec_t [pd_pkg::NumLanes-1:0]          dec_i,
  input  pd_chk_pkg::pd_barrier_t                                 barrier_i,
  input  pd_chk_pkg::pd_raa_steps_t                               steps_i,
  input  pd_chk_pkg::pd_raa_steps_t                               steps_late_i,
  input  pd_pkg::pd_treg_t                                        mmt_i,
  output logic [pd_pkg::NumLanes-1:0]                             over_o,
  output logic [pd_pkg::NumLanes-1:0][pd_chk_pkg::CountWidth-1:0] count_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes        = pd_pkg::NumLanes;
  localparam int unsigned Ranks        = Cfg.NumRanks;
  localparam int unsigned Indexes      = Cfg.NumBanksPerGroup;
  localparam int unsigned BanksPerRank = Cfg.NumBankGroups * Cfg.NumBanksPerGroup;
  localparam int unsigned Banks        = Ranks * BanksPerRank;
  localparam int unsigned IndexWidth   = pd_pkg::clog2_min1(Banks);
  localparam int unsigned SumWidth     = CountWidth + 3;
  localparam int unsigned RaaWidth     = pd_pkg::TimingRegWidth;

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [LaneSrcWidth-1:0]    count_t;

  // What part of a clock does to one counter: x becomes max(floor, x + step),
  // or floor alone once a barrier has cleared it. Each clamp (a decrement or a
  // barrier) offers the sum of the later steps as a floor. Only the last
  // barrier counts, since it clears what came before.
  localparam int unsigned Floors = Lanes + 1;

  typedef struct packed {
    logic                    forget;
    sum_t                    step;
    logic [Floors-1:0]       floor_valid;
    sum_t [Floors-1:0]       floor;
  } sums_t;

  typedef struct packed {
    logic forget;
    sum_t step;
    logic floor_valid;
    sum_t floor;
  } effect_t;

  // lanes acting on the counter of bank (rank, bank index in rank)
  function automatic logic covers(int unsigned j, int unsigned rank, int unsigned bank);
    return dec_i[j].valid && int'(lanes_i[j].rank) == int'(rank) &&
           (dec_i[j].all_banks ||
            (dec_i[j].index_banks &&
             int'(lanes_i[j].bank) == int'(bank % Cfg.NumBanksPerGroup)) ||
            (!dec_i[j].all_banks && !dec_i[j].index_banks &&
             int'(lanes_i[j].bg) * Cfg.NumBanksPerGroup + int'(lanes_i[j].bank) == int'(bank)));
  endfunction

  // The decrements of a range are read from the table, so only the count of
  // ACTs is added.
  function automatic sum_t steps(logic [Lanes-1:0] inc, logic [Lanes-1:0] ref_dec,
                                 logic [Lanes-1:0] rfm_dec, int unsigned from, int unsigned to);
    logic [Lanes-1:0] range;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      range[lane] = lane >= from && lane < to;
    end
    return sum_t'(steps_i[count_ones(ref_dec & range)][count_ones(rfm_dec & range)]) +
           sum_t'(count_ones(inc & range));
  endfunction

  // Floor candidate 0 is the last barrier, candidate j + 1 the decrement of
  // lane j. Every candidate is a sum from some position to the end, so the
  // barrier only selects one of these sums and its position never reaches an
  // add.
  function automatic sums_t sums(int unsigned rank, int unsigned bank, int unsigned to);
    sums_t result;
    logic [Lanes-1:0] inc;
    logic [Lanes-1:0] ref_dec;
    logic [Lanes-1:0] rfm_dec;
    sum_t [Lanes:0]   suffix;
    logic [Lanes:0]   zero_at;
    logic [Lanes:0]   last_zero;
    for (int unsigned j = 0; j < Lanes; j++) begin
      inc[j]     = covers(j, rank, bank) && dec_i[j].act;
      ref_dec[j] = covers(j, rank, bank) && (dec_i[j].refab || dec_i[j].refsb);
      rfm_dec[j] = covers(j, rank, bank) && (dec_i[j].rfmab || dec_i[j].rfmsb);
    end
    for (int unsigned p = 0; p <= Lanes; p++) begin
      suffix[p]  = steps(inc, ref_dec, rfm_dec, p, to);
      zero_at[p] = p <= to && ((p == 0 && barrier_i.clear) || drop_at(barrier_i, rank, p));
    end
    for (int unsigned p = 0; p <= Lanes; p++) begin
      last_zero[p] = zero_at[p];
      for (int unsigned q = p + 1; q <= Lanes; q++) begin
        last_zero[p] = last_zero[p] && !zero_at[q];
      end
    end
    result                = '0;
    result.step           = suffix[0];
    result.forget         = |zero_at;
    result.floor_valid[0] = result.forget;
    for (int unsigned p = 0; p <= Lanes; p++) begin
      if (last_zero[p]) begin
        result.floor[0] = result.floor[0] | suffix[p];
      end
    end
    for (int unsigned j = 0; j < Lanes; j++) begin
      logic cleared;
      cleared = 1'b0;
      for (int unsigned q = j + 1; q <= Lanes; q++) begin
        cleared = cleared || zero_at[q];
      end
      result.floor_valid[j+1] = (ref_dec[j] || rfm_dec[j]) && j < to && !cleared;
      result.floor[j+1]       = suffix[j+1];
    end
    return result;
  endfunction

  // the largest floor, from all pairwise compares at once
  function automatic effect_t largest(sums_t in);
    effect_t result;
    result.forget      = in.forget;
    result.step        = in.step;
    result.floor_valid = |in.floor_valid;
    result.floor       = '0;
    for (int unsigned i = 0; i < Floors; i++) begin
      logic wins;
      wins = in.floor_valid[i];
      for (int unsigned j = 0; j < Floors; j++) begin
        if (j != i && in.floor_valid[j] &&
            (j < i ? in.floor[j] > in.floor[i] : in.floor[j] >= in.floor[i])) begin
          wins = 1'b0;
        end
      end
      if (wins) begin
        result.floor = result.floor | in.floor[i];
      end
    end
    return result;
  endfunction

  // Only the banks of ACT lanes need the clamp candidates. Every other bank
  // sees decrements alone, which add up to one saturating subtract. Those
  // banks keep their counts of decrements, and the amount is read from the
  // table of the lanes' clock beside the counter in the next clock.
  sums_t [Lanes-1:0]                     before_d;
  sums_t [Lanes-1:0]                     whole_d;
  logic [Lanes-1:0]                      act_d;
  logic [Lanes-1:0][Banks-1:0]           lane_at_d;
  logic [Lanes-1:0][Banks-1:0]           lane_last_d;
  logic [Ranks-1:0]                      forget_d;
  logic [Ranks-1:0][Indexes-1:0]         clamp_d;
  count_t [Ranks-1:0][Indexes-1:0]       ref_count_d;
  count_t [Ranks-1:0][Indexes-1:0]       rfm_count_d;

  always_comb begin
    logic [Lanes-1:0][IndexWidth-1:0] lane_bank;
    for (int unsigned k = 0; k < Lanes; k++) begin
      int unsigned rank;
      int unsigned bank;
      rank = int'(lanes_i[k].rank) < Ranks ? int'(lanes_i[k].rank) : 0;
      bank = int'(lanes_i[k].bg) * Cfg.NumBanksPerGroup + int'(lanes_i[k].bank);
      bank = bank < BanksPerRank ? bank : 0;
      lane_bank[k]   = IndexWidth'(rank * BanksPerRank + bank);
      act_d[k]       = dec_i[k].act;
      before_d[k]    = sums(rank, bank, k);
      whole_d[k]     = sums(rank, bank, Lanes);
    end
    for (int unsigned k = 0; k < Lanes; k++) begin
      logic last;
      last = act_d[k];
      for (int unsigned j = k + 1; j < Lanes; j++) begin
        if (act_d[j] && lane_bank[j] == lane_bank[k]) begin
          last = 1'b0;
        end
      end
      for (int unsigned i = 0; i < Banks; i++) begin
        lane_at_d[k][i]   = int'(lane_bank[k]) == int'(i);
        lane_last_d[k][i] = last && lane_at_d[k][i];
      end
    end
    for (int unsigned r = 0; r < Ranks; r++) begin
      forget_d[r] = marked(barrier_i, drop_hit(barrier_i, r));
      for (int unsigned b = 0; b < Indexes; b++) begin
        logic [Lanes-1:0] ref_dec;
        logic [Lanes-1:0] rfm_dec;
        for (int unsigned j = 0; j < Lanes; j++) begin
          ref_dec[j] = covers(j, r, b) && (dec_i[j].refab || dec_i[j].refsb) &&
                       (dec_i[j].all_banks || dec_i[j].index_banks);
          rfm_dec[j] = covers(j, r, b) && (dec_i[j].rfmab || dec_i[j].rfmsb) &&
                       (dec_i[j].all_banks || dec_i[j].index_banks);
        end
        clamp_d[r][b]     = |(ref_dec | rfm_dec);
        ref_count_d[r][b] = count_ones(ref_dec);
        rfm_count_d[r][b] = count_ones(rfm_dec);
      end
    end
  end

  // The candidate sums are registered at the end of the lanes' clock, and the
  // largest floor is found in the next clock beside the add it competes with.
  // InputStage, where the lanes come a clock early, adds one more register.
  localparam int unsigned Delay = InputStage ? 2 : 1;

  sums_t [Lanes-1:0]                             before_s;
  sums_t [Lanes-1:0]                             whole_s;
  sums_t [Lanes-1:0]                             before_q;
  sums_t [Lanes-1:0]                             whole_q;
  logic [Delay-1:0][Lanes-1:0]                   act_q;
  logic [Delay-1:0][Lanes-1:0][Banks-1:0]        lane_at_q;
  logic [Delay-1:0][Lanes-1:0][Banks-1:0]        lane_last_q;
  logic [Delay-1:0][Ranks-1:0]                   forget_q;
  logic [Delay-1:0][Ranks-1:0][Indexes-1:0]      clamp_q;
  count_t [Delay-1:0][Ranks-1:0][Indexes-1:0]    ref_count_q;
  count_t [Delay-1:0][Ranks-1:0][Indexes-1:0]    rfm_count_q;
  pd_raa_steps_t                                 steps_late;

  if (InputStage) begin : g_stage
    pd_raa_steps_t steps_late_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        before_s     <= '0;
        whole_s      <= '0;
        steps_late_q <= '0;
      end else begin
        before_s     <= before_d;
        whole_s      <= whole_d;
        steps_late_q <= steps_late_i;
      end
    end

    assign steps_late = steps_late_q;
  end else begin : g_through
    assign before_s   = before_d;
    assign whole_s    = whole_d;
    assign steps_late = steps_late_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_q    <= '0;
      whole_q     <= '0;
      act_q       <= '0;
      lane_at_q   <= '0;
      lane_last_q <= '0;
      forget_q    <= '0;
      clamp_q     <= '0;
      ref_count_q <= '0;
      rfm_count_q <= '0;
    end else begin
      before_q       <= before_s;
      whole_q        <= whole_s;
      act_q[0]       <= act_d;
      lane_at_q[0]   <= lane_at_d;
      lane_last_q[0] <= lane_last_d;
      forget_q[0]    <= forget_d;
      clamp_q[0]     <= clamp_d;
      ref_count_q[0] <= ref_count_d;
      rfm_count_q[0] <= rfm_count_d;
      for (int unsigned d = 1; d < Delay; d++) begin
        act_q[d]       <= act_q[d-1];
        lane_at_q[d]   <= lane_at_q[d-1];
        lane_last_q[d] <= lane_last_q[d-1];
        forget_q[d]    <= forget_q[d-1];
        clamp_q[d]     <= clamp_q[d-1];
        ref_count_q[d] <= ref_count_q[d-1];
        rfm_count_q[d] <= rfm_count_q[d-1];
      end
    end
  end

  function automatic logic [RaaWidth-1:0] apply(effect_t change, logic [RaaWidth-1:0] value);
    sum_t result;
    result = change.forget ? sum_t'(0) : sum_t'({1'b0, value}) + change.step;
    if (change.floor_valid && change.floor > result) begin
      result = change.floor;
    end
    if (result < 0) begin
      return '0;
    end else if (result > sum_t'({RaaWidth{1'b1}})) begin
      return '1;
    end
    return result[RaaWidth-1:0];
  endfunction

  effect_t [Lanes-1:0] before_effect;
  effect_t [Lanes-1:0] whole_effect;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      before_effect[k] = largest(before_q[k]);
      whole_effect[k]  = largest(whole_q[k]);
    end
  end

  // decrement of a bank without an ACT, as an AND-OR select of the table
  function automatic sum_t late_step(count_t ref_count, count_t rfm_count);
    sum_t result;
    result = '0;
    for (int unsigned r = 0; r <= Lanes; r++) begin
      for (int unsigned f = 0; f <= Lanes; f++) begin
        if (int'(ref_count) == int'(r) && int'(rfm_count) == int'(f)) begin
          result = result | sum_t'(steps_late[r][f]);
        end
      end
    end
    return result;
  endfunction

  // counters
  logic [Banks-1:0][RaaWidth-1:0] raa_q;
  logic [Banks-1:0][RaaWidth-1:0] raa_d;

  always_comb begin
    for (int unsigned i = 0; i < Banks; i++) begin
      int unsigned rank;
      int unsigned index;
      sum_t        left;
      rank  = i / BanksPerRank;
      index = (i % BanksPerRank) % Indexes;
      left  = sum_t'({1'b0, raa_q[i]}) +
              late_step(ref_count_q[Delay-1][rank][index], rfm_count_q[Delay-1][rank][index]);
      if (forget_q[Delay-1][rank]) begin
        raa_d[i] = '0;
      end else if (clamp_q[Delay-1][rank][index]) begin
        raa_d[i] = left < 0 ? '0 : RaaWidth'(left);
      end else begin
        raa_d[i] = raa_q[i];
      end
      for (int unsigned k = 0; k < Lanes; k++) begin
        if (lane_last_q[Delay-1][k][i]) begin
          raa_d[i] = apply(whole_effect[k], raa_q[i]);
        end
      end
    end
  end

  // counter of each lane's bank, from its one-hot select
  logic [Lanes-1:0][RaaWidth-1:0] lane_raa;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      lane_raa[k] = '0;
      for (int unsigned i = 0; i < Banks; i++) begin
        if (lane_at_q[Delay-1][k][i]) begin
          lane_raa[k] = lane_raa[k] | raa_q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raa_q   <= '0;
      over_o  <= '0;
      count_o <= '0;
    end else begin
      raa_q <= raa_d;
      for (int unsigned k = 0; k < Lanes; k++) begin
        logic [RaaWidth:0] after;
        after      = {1'b0, apply(before_effect[k], lane_raa[k])} + 1'b1;
        over_o[k]  <= act_q[Delay-1][k] && after > {1'b0, mmt_i};
        count_o[k] <= CountWidth'(after);
      end
    end
  end

`ifndef SYNTHESIS
  // an ACT lane names exactly one bank
  for (genvar k = 0; k < Lanes; k++) begin : g_assert
    ap_lane_at_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_q[Delay-1][k] |-> $onehot(lane_at_q[Delay-1][k]));
  end
`endif

endmodule
