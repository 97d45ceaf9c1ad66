module pd_cover_ingress_skid (
  input logic                                          clk_i,
  input logic                                          rst_ni,
  input logic             [pd_pkg::PhasesPerClock-1:0] tap_valid_q,
  input pd_pkg::pd_drop_t                              drop_o
);

  cp_tap_five :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      tap_valid_q
  ) >= pd_pkg::NumLanes);

  cp_skid_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_o.valid);

endmodule

bind pd_ingress_skid pd_cover_ingress_skid u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .tap_valid_q(tap_valid_q),
  .drop_o     (drop_o)
);
