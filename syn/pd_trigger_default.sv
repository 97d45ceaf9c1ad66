// pd_trigger of the default build, for a layout run of the unit alone.
// Inputs are registered as the ingress, the checker, the time base and the
// register block drive them, so the read response follows a request by one
// clock more than in pd_top.
module pd_trigger_default (
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,
  input  pd_pkg::pd_lanes_t [pd_pkg::PdDefaultCfg.NumSubch-1:0]                     lanes_i,
  input  pd_pkg::pd_itime_t [pd_pkg::PdDefaultCfg.NumSubch-1:0]                     released_i,
  input  pd_pkg::pd_viol_t  [pd_pkg::PdDefaultCfg.NumSubch-1:0][pd_pkg::NumLanes:0] viol_i,
  input  pd_pkg::pd_itime_t                                      stamp_itime_i,
  input  pd_pkg::pd_ts_t                                         stamp_ts_i,
  input  logic                                                   trig_i,
  output logic                                                   trig_o,
  output pd_pkg::pd_rec_t                                        rec_o,
  output pd_pkg::pd_itime_t                                      bound_o,
  input  pd_pkg::pd_ureg_req_t                                   req_i,
  output pd_pkg::pd_ureg_rsp_t                                   rsp_o
);

  localparam int unsigned NumSubch = pd_pkg::PdDefaultCfg.NumSubch;

  pd_pkg::pd_lanes_t    [NumSubch-1:0]                     lanes_q;
  pd_pkg::pd_itime_t    [NumSubch-1:0]                     released_q;
  pd_pkg::pd_viol_t     [NumSubch-1:0][pd_pkg::NumLanes:0] viol_q;
  pd_pkg::pd_itime_t                                       stamp_itime_q;
  pd_pkg::pd_ts_t                                          stamp_ts_q;
  logic                                                    trig_q;
  pd_pkg::pd_ureg_req_t                                    req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q       <= '0;
      released_q    <= '0;
      viol_q        <= '0;
      stamp_itime_q <= '0;
      stamp_ts_q    <= '0;
      trig_q        <= 1'b0;
      req_q         <= '0;
    end else begin
      lanes_q       <= lanes_i;
      released_q    <= released_i;
      viol_q        <= viol_i;
      stamp_itime_q <= stamp_itime_i;
      stamp_ts_q    <= stamp_ts_i;
      trig_q        <= trig_i;
      req_q         <= req_i;
    end
  end

  pd_trigger #(
    .Cfg(pd_pkg::PdDefaultCfg)
  ) u_trigger (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lanes_i      (lanes_q),
    .released_i   (released_q),
    .viol_i       (viol_q),
    .stamp_itime_i(stamp_itime_q),
    .stamp_ts_i   (stamp_ts_q),
    .trig_i       (trig_q),
    .trig_o       (trig_o),
    .rec_o        (rec_o),
    .bound_o      (bound_o),
    .req_i        (req_q),
    .rsp_o        (rsp_o)
  );

endmodule
