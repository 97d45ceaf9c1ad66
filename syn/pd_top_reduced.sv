module pd_top_reduced
  import pd_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  pd_slot_t    [PdMinCfg.NumSubch-1:0][7:0] tap_i,
  input  logic        [                 63:0]      systime_i,
  input  logic                                     systime_load_i,
  input  logic                                     trig_i,
  output logic                                     trig_o,
  input  pd_apb_req_t                              apb_req_i,
  output pd_apb_rsp_t                              apb_rsp_o,
  output pd_axi_req128_t                           axi_req_o,
  input  pd_axi_rsp128_t                           axi_rsp_i,
  output logic                                     irq_o
);

  // minimum sizes with every unit built in
  function automatic pd_cfg_t reduced_cfg();
    pd_cfg_t cfg;
    cfg             = PdMinCfg;
    cfg.HasCodec    = 1'b1;
    cfg.HasChecker  = 1'b1;
    cfg.HasStats    = 1'b1;
    cfg.HasAxiDrain = 1'b1;
    return cfg;
  endfunction

  localparam pd_cfg_t ReducedCfg = reduced_cfg();

  pd_top #(
    .Cfg      (ReducedCfg),
    .axi_req_t(pd_axi_req128_t),
    .axi_rsp_t(pd_axi_rsp128_t)
  ) u_top (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tap_i         (tap_i),
    .systime_i     (systime_i),
    .systime_load_i(systime_load_i),
    .trig_i        (trig_i),
    .trig_o        (trig_o),
    .apb_req_i     (apb_req_i),
    .apb_rsp_o     (apb_rsp_o),
    .axi_req_o     (axi_req_o),
    .axi_rsp_i     (axi_rsp_i),
    .irq_o         (irq_o)
  );

endmodule
