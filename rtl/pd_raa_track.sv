module pd_raa_track #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  input  pd_pkg::pd_lanes_t                                       lanes_i,
  input  pd_chk_pkg::pd_cmd_dec_t [pd_pkg::NumLanes-1:0]          dec_i,
  input  pd_chk_pkg::pd_barrier_t                                 barrier_i,
  input  logic [pd_pkg::NumLanes:0][pd_chk_pkg::CountWidth+2:0]   dec_step_i,
  input  logic [pd_pkg::NumLanes:0][pd_chk_pkg::CountWidth+2:0]   imt_step_i,
  input  pd_pkg::pd_treg_t                                        mmt_i,
  output logic [pd_pkg::NumLanes-1:0]                             over_o,
  output logic [pd_pkg::NumLanes-1:0][pd_chk_pkg::CountWidth-1:0] count_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes        = pd_pkg::NumLanes;
  localparam int unsigned Ranks        = Cfg.NumRanks;
  localparam int unsigned BanksPerRank = Cfg.NumBankGroups * Cfg.NumBanksPerGroup;
  localparam int unsigned Banks        = Ranks * BanksPerRank;
  localparam int unsigned SumWidth     = CountWidth + 3;
  localparam int unsigned RaaWidth     = pd_pkg::TimingRegWidth;
  localparam int unsigned Points       = 2 * Lanes + 1;

  typedef logic signed [SumWidth-1:0] sum_t;

  // What a clock does to one counter: x becomes max(floor, x + step), or just
  // floor once a barrier has cleared it. Each clamp (a decrement or a barrier)
  // offers the sum of the steps after it as a floor candidate.
  typedef struct packed {
    logic                     forget;
    sum_t                     step;
    logic [Points-1:0]        floor_valid;
    sum_t [Points-1:0]        floor;
  } effect_t;

  function automatic logic covers(int unsigned j, int unsigned bank);
    return int'(lanes_i[j].rank) == int'(bank / BanksPerRank) &&
           (dec_i[j].all_banks ||
            (dec_i[j].index_banks &&
             int'(lanes_i[j].bank) == int'((bank % BanksPerRank) % Cfg.NumBanksPerGroup)) ||
            (!dec_i[j].all_banks && !dec_i[j].index_banks &&
             int'(lanes_i[j].bg) == int'((bank % BanksPerRank) / Cfg.NumBanksPerGroup) &&
             int'(lanes_i[j].bank) == int'((bank % BanksPerRank) % Cfg.NumBanksPerGroup)));
  endfunction

  // sum of the steps of lanes [from, to) on one counter
  function automatic sum_t steps(logic [Lanes-1:0] inc, logic [Lanes-1:0] ref_dec,
                                 logic [Lanes-1:0] rfm_dec, int unsigned from, int unsigned to);
    logic [Lanes-1:0] range;
    for (int unsigned j = 0; j < Lanes; j++) begin
      range[j] = j >= from && j < to;
    end
    return sum_t'(count_ones(inc & range)) - sum_t'(dec_step_i[count_ones(ref_dec & range)]) -
           sum_t'(imt_step_i[count_ones(rfm_dec & range)]);
  endfunction

  function automatic effect_t effect(logic [Lanes-1:0] inc, logic [Lanes-1:0] ref_dec,
                                     logic [Lanes-1:0] rfm_dec, logic [Lanes:0] zero,
                                     int unsigned to);
    effect_t result;
    result        = '0;
    for (int unsigned p = 0; p <= Lanes; p++) begin
      result.forget = result.forget || (zero[p] && p <= to);
    end
    result.step   = steps(inc, ref_dec, rfm_dec, 0, to);
    for (int unsigned p = 0; p <= Lanes; p++) begin
      result.floor_valid[p] = zero[p] && p <= to;
      result.floor[p]       = steps(inc, ref_dec, rfm_dec, p, to);
    end
    for (int unsigned j = 0; j < Lanes; j++) begin
      result.floor_valid[Lanes+1+j] = (ref_dec[j] || rfm_dec[j]) && j < to;
      result.floor[Lanes+1+j]       = steps(inc, ref_dec, rfm_dec, j + 1, to);
    end
    return result;
  endfunction

  // clamp points of this clock
  effect_t [Banks-1:0] bank_effect;
  effect_t [Lanes-1:0] lane_effect;
  logic [Lanes-1:0][$clog2(Banks)-1:0] lane_index;

  always_comb begin
    for (int unsigned i = 0; i < Banks; i++) begin
      logic [Lanes-1:0] inc;
      logic [Lanes-1:0] ref_dec;
      logic [Lanes-1:0] rfm_dec;
      logic [Lanes:0] zero;
      for (int unsigned j = 0; j < Lanes; j++) begin
        logic hit;
        hit        = dec_i[j].valid && covers(j, i);
        inc[j]     = hit && dec_i[j].act;
        ref_dec[j] = hit && (dec_i[j].refab || dec_i[j].refsb);
        rfm_dec[j] = hit && (dec_i[j].rfmab || dec_i[j].rfmsb);
      end
      for (int unsigned p = 0; p <= Lanes; p++) begin
        zero[p] = (p == 0 && barrier_i.clear) ||
                  (barrier_i.drop && barrier_i.ranks[i / BanksPerRank] &&
                   barrier_i.pos == LaneSrcWidth'(p));
      end
      bank_effect[i] = effect(inc, ref_dec, rfm_dec, zero, Lanes);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      int unsigned rank;
      int unsigned bank;
      logic [Lanes-1:0] inc;
      logic [Lanes-1:0] ref_dec;
      logic [Lanes-1:0] rfm_dec;
      logic [Lanes:0] zero;
      rank = int'(lanes_i[k].rank) < Ranks ? int'(lanes_i[k].rank) : 0;
      bank = int'(lanes_i[k].bg) * Cfg.NumBanksPerGroup + int'(lanes_i[k].bank);
      bank = bank < BanksPerRank ? bank : 0;
      lane_index[k] = $clog2(Banks)'(rank * BanksPerRank + bank);
      for (int unsigned j = 0; j < Lanes; j++) begin
        logic hit;
        hit        = dec_i[j].valid && covers(j, rank * BanksPerRank + bank);
        inc[j]     = hit && dec_i[j].act;
        ref_dec[j] = hit && (dec_i[j].refab || dec_i[j].refsb);
        rfm_dec[j] = hit && (dec_i[j].rfmab || dec_i[j].rfmsb);
      end
      for (int unsigned p = 0; p <= Lanes; p++) begin
        zero[p] = (p == 0 && barrier_i.clear) ||
                  (barrier_i.drop && barrier_i.ranks[rank] && barrier_i.pos == LaneSrcWidth'(p));
      end
      lane_effect[k] = effect(inc, ref_dec, rfm_dec, zero, k);
    end
  end

  effect_t [Banks-1:0] bank_effect_q;
  effect_t [Lanes-1:0] lane_effect_q;
  logic [Lanes-1:0][$clog2(Banks)-1:0] lane_index_q;
  logic [Lanes-1:0] lane_act_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_effect_q <= '0;
      lane_effect_q <= '0;
      lane_index_q  <= '0;
      lane_act_q    <= '0;
    end else begin
      bank_effect_q <= bank_effect;
      lane_effect_q <= lane_effect;
      lane_index_q  <= lane_index;
      for (int unsigned k = 0; k < Lanes; k++) begin
        lane_act_q[k] <= dec_i[k].act;
      end
    end
  end

  function automatic sum_t apply(effect_t effect, logic [RaaWidth-1:0] value);
    sum_t result;
    result = effect.forget ? sum_t'(0) : sum_t'({1'b0, value}) + effect.step;
    for (int unsigned p = 0; p < Points; p++) begin
      if (effect.floor_valid[p] && effect.floor[p] > result) begin
        result = effect.floor[p];
      end
    end
    return result;
  endfunction

  function automatic logic [RaaWidth-1:0] saturate(sum_t value);
    if (value < 0) begin
      return '0;
    end else if (value > sum_t'({RaaWidth{1'b1}})) begin
      return '1;
    end
    return value[RaaWidth-1:0];
  endfunction

  // counters
  logic [Banks-1:0][RaaWidth-1:0] raa_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raa_q   <= '0;
      over_o  <= '0;
      count_o <= '0;
    end else begin
      for (int unsigned i = 0; i < Banks; i++) begin
        raa_q[i] <= saturate(apply(bank_effect_q[i], raa_q[i]));
      end
      for (int unsigned k = 0; k < Lanes; k++) begin
        logic [RaaWidth:0] after;
        after      = {1'b0, saturate(apply(lane_effect_q[k], raa_q[lane_index_q[k]]))} + 1'b1;
        over_o[k]  <= lane_act_q[k] && after > {1'b0, mmt_i};
        count_o[k] <= CountWidth'(after);
      end
    end
  end

endmodule
