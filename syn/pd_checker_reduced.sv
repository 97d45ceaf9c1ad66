// pd_checker of the default build cut to one subchannel of one rank, with
// the default bank groups, for a layout of the unit alone. Inputs are
// registered as the ingress, the time base and the registers drive them.
module pd_checker_reduced
  import pd_pkg::*;
#(
  localparam pd_cfg_t Cfg = '{
    NumSubch:         1,
    NumRanks:         1,
    NumBankGroups:    PdDefaultCfg.NumBankGroups,
    NumBanksPerGroup: PdDefaultCfg.NumBanksPerGroup,
    TsWidth:          PdDefaultCfg.TsWidth,
    TrigStates:       PdDefaultCfg.TrigStates,
    TrigComparators:  PdDefaultCfg.TrigComparators,
    TopK:             PdDefaultCfg.TopK,
    VictimDepth:      PdDefaultCfg.VictimDepth,
    BufferKiB:        PdDefaultCfg.BufferKiB,
    AxiDataWidth:     PdDefaultCfg.AxiDataWidth,
    AxiAddrWidth:     PdDefaultCfg.AxiAddrWidth,
    AxiIdWidth:       PdDefaultCfg.AxiIdWidth,
    SkidDepth:        PdDefaultCfg.SkidDepth,
    TraceFifoDepth:   PdDefaultCfg.TraceFifoDepth,
    SideFifoDepth:    PdDefaultCfg.SideFifoDepth,
    HasCodec:         PdDefaultCfg.HasCodec,
    HasChecker:       PdDefaultCfg.HasChecker,
    HasStats:         PdDefaultCfg.HasStats,
    HasAxiDrain:      PdDefaultCfg.HasAxiDrain
  }
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           enable_i,
  input  pd_timing_t                     timing_i,
  input  logic       [             63:0] rule_enable_i,
  input  logic       [             63:0] margin_mask_i,
  input  pd_lanes_t                      lanes_i,
  input  pd_drop_t                       drop_i,
  input  pd_itime_t                      released_i,
  input  logic                           load_seen_i,
  input  pd_itime_t                      load_itime_i,
  input  pd_ts_t                         stamp_ts_i,
  output pd_lanes_t                      lanes_o,
  output pd_drop_t                       drop_o,
  output pd_itime_t                      released_o,
  output pd_viol_t   [       NumLanes:0] viol_o,
  output pd_itime_t                      viol_wm_o,
  output logic       [NumRules-1:0][7:0] viol_inc_o,
  output logic       [             15:0] skipped_inc_o,
  output pd_margin_t [     NumRules-1:0] min_margin_o,
  input  logic       [     NumRules-1:0] min_clear_i,
  output pd_margin_t                     margin_sample_o
);

  logic                      enable_q;
  pd_timing_t                timing_q;
  logic       [        63:0] rule_enable_q;
  logic       [        63:0] margin_mask_q;
  pd_lanes_t                 lanes_q;
  pd_drop_t                  drop_q;
  pd_itime_t                 released_q;
  logic                      load_seen_q;
  pd_itime_t                 load_itime_q;
  pd_ts_t                    stamp_ts_q;
  logic       [NumRules-1:0] min_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      timing_q      <= '0;
      rule_enable_q <= '0;
      margin_mask_q <= '0;
      lanes_q       <= '0;
      drop_q        <= '0;
      released_q    <= '0;
      load_seen_q   <= 1'b0;
      load_itime_q  <= '0;
      stamp_ts_q    <= '0;
      min_clear_q   <= '0;
    end else begin
      enable_q      <= enable_i;
      timing_q      <= timing_i;
      rule_enable_q <= rule_enable_i;
      margin_mask_q <= margin_mask_i;
      lanes_q       <= lanes_i;
      drop_q        <= drop_i;
      released_q    <= released_i;
      load_seen_q   <= load_seen_i;
      load_itime_q  <= load_itime_i;
      stamp_ts_q    <= stamp_ts_i;
      min_clear_q   <= min_clear_i;
    end
  end

  pd_checker #(
    .Cfg(Cfg)
  ) u_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (enable_q),
    .timing_i       (timing_q),
    .rule_enable_i  (rule_enable_q),
    .margin_mask_i  (margin_mask_q),
    .lanes_i        (lanes_q),
    .drop_i         (drop_q),
    .released_i     (released_q),
    .load_seen_i    (load_seen_q),
    .load_itime_i   (load_itime_q),
    .stamp_ts_i     (stamp_ts_q),
    .lanes_o        (lanes_o),
    .drop_o         (drop_o),
    .released_o     (released_o),
    .viol_o         (viol_o),
    .viol_wm_o      (viol_wm_o),
    .viol_inc_o     (viol_inc_o),
    .skipped_inc_o  (skipped_inc_o),
    .min_margin_o   (min_margin_o),
    .min_clear_i    (min_clear_q),
    .margin_sample_o(margin_sample_o)
  );

endmodule
