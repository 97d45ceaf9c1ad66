// the checker bench at the largest and smallest builds
module tb_checker_max;
  tb_checker #(
    .Cfg(pd_pkg::PdMaxCfg)
  ) u_bench ();
endmodule

module tb_checker_min;
  localparam pd_pkg::pd_cfg_t MinCfg = '{
    NumSubch:         1,
    NumRanks:         1,
    NumBankGroups:    2,
    NumBanksPerGroup: 2,
    TsWidth:          48,
    TrigStates:       4,
    TrigComparators:  4,
    TopK:             4,
    VictimDepth:      2,
    BufferKiB:        64,
    AxiDataWidth:     128,
    AxiAddrWidth:     48,
    AxiIdWidth:       4,
    SkidDepth:        32,
    TraceFifoDepth:   16,
    SideFifoDepth:    16,
    HasCodec:         1'b0,
    HasChecker:       1'b1,
    HasStats:         1'b0,
    HasAxiDrain:      1'b0
  };
  tb_checker #(
    .Cfg(MinCfg)
  ) u_bench ();
endmodule
