module pd_raa_track #(
  parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
  parameter bit              InputStage = 1'b0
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
  localparam int unsigned Indexes      = Cfg.NumBanksPerGroup;
  localparam int unsigned BanksPerRank = Cfg.NumBankGroups * Cfg.NumBanksPerGroup;
  localparam int unsigned Banks        = Ranks * BanksPerRank;
  localparam int unsigned IndexWidth   = pd_pkg::clog2_min1(Banks);
  localparam int unsigned SumWidth     = CountWidth + 3;
  localparam int unsigned RaaWidth     = pd_pkg::TimingRegWidth;

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [SumWidth-1:0]        step_t;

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

  function automatic sum_t steps(logic [Lanes-1:0] inc, logic [Lanes-1:0] ref_dec,
                                 logic [Lanes-1:0] rfm_dec, int unsigned from, int unsigned to);
    logic [Lanes-1:0] range;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      range[lane] = lane >= from && lane < to;
    end
    return sum_t'(count_ones(inc & range)) - sum_t'(dec_step_i[count_ones(ref_dec & range)]) -
           sum_t'(imt_step_i[count_ones(rfm_dec & range)]);
  endfunction

  // floor candidate 0 is the last barrier, candidate j + 1 the decrement of lane j
  function automatic sums_t sums(int unsigned rank, int unsigned bank, int unsigned to);
    sums_t result;
    logic [Lanes-1:0] inc;
    logic [Lanes-1:0] ref_dec;
    logic [Lanes-1:0] rfm_dec;
    int unsigned last_zero;
    for (int unsigned j = 0; j < Lanes; j++) begin
      inc[j]     = covers(j, rank, bank) && dec_i[j].act;
      ref_dec[j] = covers(j, rank, bank) && (dec_i[j].refab || dec_i[j].refsb);
      rfm_dec[j] = covers(j, rank, bank) && (dec_i[j].rfmab || dec_i[j].rfmsb);
    end
    result      = '0;
    result.step = steps(inc, ref_dec, rfm_dec, 0, to);
    last_zero   = 0;
    for (int unsigned p = 0; p <= Lanes; p++) begin
      if (p <= to && ((p == 0 && barrier_i.clear) || drop_at(barrier_i, rank, p))) begin
        result.forget = 1'b1;
        last_zero     = p;
      end
    end
    result.floor_valid[0] = result.forget;
    result.floor[0]       = steps(inc, ref_dec, rfm_dec, last_zero, to);
    for (int unsigned j = 0; j < Lanes; j++) begin
      result.floor_valid[j+1] = (ref_dec[j] || rfm_dec[j]) && j < to &&
                                !(result.forget && j < last_zero);
      result.floor[j+1]       = steps(inc, ref_dec, rfm_dec, j + 1, to);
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
  // sees decrements alone, which add up to one saturating subtract.
  sums_t [Lanes-1:0]                   before_d;
  sums_t [Lanes-1:0]                   whole_d;
  logic [Lanes-1:0]                    act_d;
  logic [Lanes-1:0]                    last_act_d;
  logic [Lanes-1:0][IndexWidth-1:0]    lane_bank_d;
  logic [Ranks-1:0]                    forget_d;
  logic [Ranks-1:0][Indexes-1:0]       clamp_d;
  step_t [Ranks-1:0][Indexes-1:0]      drop_d;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      int unsigned rank;
      int unsigned bank;
      rank = int'(lanes_i[k].rank) < Ranks ? int'(lanes_i[k].rank) : 0;
      bank = int'(lanes_i[k].bg) * Cfg.NumBanksPerGroup + int'(lanes_i[k].bank);
      bank = bank < BanksPerRank ? bank : 0;
      lane_bank_d[k] = IndexWidth'(rank * BanksPerRank + bank);
      act_d[k]       = dec_i[k].act;
      before_d[k]    = sums(rank, bank, k);
      whole_d[k]     = sums(rank, bank, Lanes);
    end
    for (int unsigned k = 0; k < Lanes; k++) begin
      last_act_d[k] = act_d[k];
      for (int unsigned j = k + 1; j < Lanes; j++) begin
        if (act_d[j] && lane_bank_d[j] == lane_bank_d[k]) begin
          last_act_d[k] = 1'b0;
        end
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
        clamp_d[r][b] = |(ref_dec | rfm_dec);
        drop_d[r][b]  = step_t'(dec_step_i[count_ones(ref_dec)]) +
                        step_t'(imt_step_i[count_ones(rfm_dec)]);
      end
    end
  end

  // The candidate sums are registered at the end of the lanes' clock, and the
  // largest floor is found in the next clock beside the add it competes with.
  // InputStage, where the lanes come a clock early, adds one more register.
  localparam int unsigned Delay = InputStage ? 2 : 1;

  sums_t [Lanes-1:0]                before_s;
  sums_t [Lanes-1:0]                whole_s;
  sums_t [Lanes-1:0]                before_q;
  sums_t [Lanes-1:0]                whole_q;
  logic [Delay-1:0][Lanes-1:0]      act_q;
  logic [Delay-1:0][Lanes-1:0]      last_act_q;
  logic [Delay-1:0][Lanes-1:0][IndexWidth-1:0] lane_bank_q;
  logic [Delay-1:0][Ranks-1:0]      forget_q;
  logic [Delay-1:0][Ranks-1:0][Indexes-1:0] clamp_q;
  step_t [Delay-1:0][Ranks-1:0][Indexes-1:0] drop_q;

  if (InputStage) begin : g_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        before_s <= '0;
        whole_s  <= '0;
      end else begin
        before_s <= before_d;
        whole_s  <= whole_d;
      end
    end
  end else begin : g_through
    assign before_s = before_d;
    assign whole_s  = whole_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_q    <= '0;
      whole_q     <= '0;
      act_q       <= '0;
      last_act_q  <= '0;
      lane_bank_q <= '0;
      forget_q    <= '0;
      clamp_q     <= '0;
      drop_q      <= '0;
    end else begin
      before_q       <= before_s;
      whole_q        <= whole_s;
      act_q[0]       <= act_d;
      last_act_q[0]  <= last_act_d;
      lane_bank_q[0] <= lane_bank_d;
      forget_q[0]    <= forget_d;
      clamp_q[0]     <= clamp_d;
      drop_q[0]      <= drop_d;
      for (int unsigned d = 1; d < Delay; d++) begin
        act_q[d]       <= act_q[d-1];
        last_act_q[d]  <= last_act_q[d-1];
        lane_bank_q[d] <= lane_bank_q[d-1];
        forget_q[d]    <= forget_q[d-1];
        clamp_q[d]     <= clamp_q[d-1];
        drop_q[d]      <= drop_q[d-1];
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

  // counters
  logic [Banks-1:0][RaaWidth-1:0] raa_q;
  logic [Banks-1:0][RaaWidth-1:0] raa_d;

  always_comb begin
    for (int unsigned i = 0; i < Banks; i++) begin
      int unsigned rank;
      int unsigned index;
      logic [SumWidth:0] left;
      rank  = i / BanksPerRank;
      index = (i % BanksPerRank) % Indexes;
      left  = {1'b0, SumWidth'(raa_q[i])} - {1'b0, drop_q[Delay-1][rank][index]};
      if (forget_q[Delay-1][rank]) begin
        raa_d[i] = '0;
      end else if (clamp_q[Delay-1][rank][index]) begin
        raa_d[i] = left[SumWidth] ? '0 : RaaWidth'(left);
      end else begin
        raa_d[i] = raa_q[i];
      end
      for (int unsigned k = 0; k < Lanes; k++) begin
        if (last_act_q[Delay-1][k] && int'(lane_bank_q[Delay-1][k]) == int'(i)) begin
          raa_d[i] = apply(whole_effect[k], raa_q[i]);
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
        after      = {1'b0, apply(before_effect[k], raa_q[lane_bank_q[Delay-1][k]])} + 1'b1;
        over_o[k]  <= act_q[Delay-1][k] && after > {1'b0, mmt_i};
        count_o[k] <= CountWidth'(after);
      end
    end
  end

endmodule
