// pd_trigger of the maximum build (eight subchannels), for a synthesis run of
// the unit alone with the same ports as the default run.
module pd_trigger_max (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  pd_pkg::pd_lanes_t    [7:0]                     lanes_i,
    input  pd_pkg::pd_itime_t    [7:0]                     released_i,
    input  pd_pkg::pd_viol_t     [7:0][pd_pkg::NumLanes:0] viol_i,
    input  pd_pkg::pd_itime_t                              stamp_itime_i,
    input  pd_pkg::pd_ts_t                                 stamp_ts_i,
    input  logic                                           trig_i,
    output logic                                           trig_o,
    output pd_pkg::pd_rec_t                                rec_o,
    output pd_pkg::pd_itime_t                              bound_o,
    input  pd_pkg::pd_ureg_req_t                           req_i,
    output pd_pkg::pd_ureg_rsp_t                           rsp_o
);

  pd_trigger #(
      .Cfg(pd_pkg::PdMaxCfg)
  ) u_trigger (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lanes_i      (lanes_i),
      .released_i   (released_i),
      .viol_i       (viol_i),
      .stamp_itime_i(stamp_itime_i),
      .stamp_ts_i   (stamp_ts_i),
      .trig_i       (trig_i),
      .trig_o       (trig_o),
      .rec_o        (rec_o),
      .bound_o      (bound_o),
      .req_i        (req_i),
      .rsp_o        (rsp_o)
  );

endmodule
