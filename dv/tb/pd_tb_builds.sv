module tb_top_min;
  tb_top #(
    .Cfg      (pd_pkg::PdMinCfg),
    .axi_req_t(pd_pkg::pd_axi_req128_t),
    .axi_rsp_t(pd_pkg::pd_axi_rsp128_t)
  ) tb ();
endmodule

module tb_top_max;
  tb_top #(
    .Cfg      (pd_pkg::PdMaxCfg),
    .axi_req_t(pd_pkg::pd_axi_req512_t),
    .axi_rsp_t(pd_pkg::pd_axi_rsp512_t)
  ) tb ();
endmodule

// default build with 64-bit timestamps
module tb_top_ts64;
  function automatic pd_pkg::pd_cfg_t wide_cfg();
    pd_pkg::pd_cfg_t cfg;
    cfg = pd_pkg::PdDefaultCfg;
    cfg.TsWidth = 64;
    return cfg;
  endfunction

  tb_top #(
    .Cfg(wide_cfg())
  ) tb ();
endmodule
