module pd_cover_checker #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input logic                                                     clk_i,
  input logic                                                     rst_ni,
  input logic                                                     enable_i,
  input pd_pkg::pd_lanes_t [Cfg.NumSubch-1:0]                     lanes_i,
  input pd_pkg::pd_viol_t  [Cfg.NumSubch-1:0][pd_pkg::NumLanes:0] viol_o
);

  import pd_pkg::*;

  typedef enum int unsigned {
    GroupLegality,
    GroupRefresh,
    GroupBank,
    GroupSpacing,
    GroupModePower,
    NumGroups
  } group_e;

  function automatic group_e group_of(pd_rule_e rule);
    if (rule <= R_ILL_REFSB_SET) return GroupLegality;
    if (rule <= R_RFMSB) return GroupRefresh;
    if (rule <= R_WRPRE) return GroupBank;
    if (rule <= R_WR_RANK) return GroupSpacing;
    return GroupModePower;
  endfunction

  function automatic logic single_bank(pd_lane_t lane);
    return lane.valid && lane.cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PREPB};
  endfunction

  function automatic logic same_bank_pair(pd_lane_t first, pd_lane_t second);
    return single_bank(first) && single_bank(second) && first.rank == second.rank &&
        first.bg == second.bg && first.bank == second.bank;
  endfunction

  // lanes
  logic same_bank;
  logic [CMD_PDX:0] lane_cmd;

  always_comb begin
    same_bank = 1'b0;
    lane_cmd  = '0;
    for (int subch = 0; subch < Cfg.NumSubch; subch++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lanes_i[subch][lane].valid) begin
          lane_cmd[lanes_i[subch][lane].cmd] = 1'b1;
        end
        for (int other = lane + 1; other < NumLanes; other++) begin
          same_bank |= same_bank_pair(lanes_i[subch][lane], lanes_i[subch][other]);
        end
      end
    end
    if (!enable_i) begin
      same_bank = 1'b0;
      lane_cmd  = '0;
    end
  end

  // violation events
  logic [NumGroups-1:0] group_hit;
  logic                 straddle;
  logic                 five_events;

  always_comb begin
    int unsigned events;
    group_hit   = '0;
    straddle    = 1'b0;
    five_events = 1'b0;
    for (int subch = 0; subch < Cfg.NumSubch; subch++) begin
      events = 0;
      for (int index = 0; index <= NumLanes; index++) begin
        if (viol_o[subch][index].valid) begin
          group_hit[group_of(viol_o[subch][index].rule)] = 1'b1;
          straddle |= viol_o[subch][index].straddle;
          events++;
        end
      end
      five_events |= events >= 5;
    end
  end

  cp_same_bank_lanes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) same_bank);

  cp_preab :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lane_cmd[CMD_PREAB]);

  cp_presb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lane_cmd[CMD_PRESB]);

  cp_refab :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lane_cmd[CMD_REFAB]);

  cp_refsb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lane_cmd[CMD_REFSB]);

  cp_rfmab :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lane_cmd[CMD_RFMAB]);

  cp_rfmsb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lane_cmd[CMD_RFMSB]);

  cp_viol_legality :
  cover property (@(posedge clk_i) disable iff (!rst_ni) group_hit[GroupLegality]);

  cp_viol_refresh :
  cover property (@(posedge clk_i) disable iff (!rst_ni) group_hit[GroupRefresh]);

  cp_viol_bank :
  cover property (@(posedge clk_i) disable iff (!rst_ni) group_hit[GroupBank]);

  cp_viol_spacing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) group_hit[GroupSpacing]);

  cp_viol_mode_power :
  cover property (@(posedge clk_i) disable iff (!rst_ni) group_hit[GroupModePower]);

  cp_viol_straddle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) straddle);

  cp_viol_five :
  cover property (@(posedge clk_i) disable iff (!rst_ni) five_events);

endmodule

bind pd_checker pd_cover_checker #(
    .Cfg(Cfg)
) u_cover (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .enable_i(enable_i),
  .lanes_i (lanes_i),
  .viol_o  (viol_o)
);
