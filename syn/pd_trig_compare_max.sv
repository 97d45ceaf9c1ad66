// The comparators of the maximum build (eight subchannels), for a synthesis
// run alone. The cross-term settings are registered as the register block
// drives them in pd_trigger, so that their port delay does not hide the
// paths between the comparators' own registers.
module pd_trig_compare_max (
    input logic clk_i,
    input logic rst_ni,
    input pd_pkg::pd_lanes_t [7:0] lanes_i,
    input pd_trig_pkg::pd_trig_cmp_t [31:0] cmp_i,
    input pd_trig_pkg::pd_trig_cross_t [pd_trig_pkg::NumCross-1:0] cross_i,
    output logic [39:0] pos_valid_o,
    output pd_pkg::pd_itime_t [39:0] pos_itime_o,
    output pd_pkg::pd_ts_t [39:0] pos_ts_o,
    output pd_pkg::pd_subch_t [39:0] pos_subch_o,
    output logic [39:0][31:0] pos_hits_o,
    output logic [39:0][pd_trig_pkg::NumCross-1:0] pos_cross_o,
    output logic [39:0][39:0] pos_src_o,
    output logic [39:0] lane_valid_o,
    output pd_pkg::pd_itime_t [39:0] lane_itime_o
);

  pd_trig_pkg::pd_trig_cross_t [pd_trig_pkg::NumCross-1:0] cross_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cross_q <= '0;
    end else begin
      cross_q <= cross_i;
    end
  end

  pd_trig_compare #(
      .Cfg(pd_pkg::PdMaxCfg)
  ) u_compare (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lanes_i     (lanes_i),
      .cmp_i       (cmp_i),
      .cross_i     (cross_q),
      .pos_valid_o (pos_valid_o),
      .pos_itime_o (pos_itime_o),
      .pos_ts_o    (pos_ts_o),
      .pos_subch_o (pos_subch_o),
      .pos_hits_o  (pos_hits_o),
      .pos_cross_o (pos_cross_o),
      .pos_src_o   (pos_src_o),
      .lane_valid_o(lane_valid_o),
      .lane_itime_o(lane_itime_o)
  );

endmodule
