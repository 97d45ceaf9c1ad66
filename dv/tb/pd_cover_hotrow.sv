module pd_cover_hotrow (
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input logic                                   first_valid,
  input logic                                   first_hits,
  input logic [pd_stats_pkg::HotCountWidth-1:0] min_plus1
);

  // a new key while no entry is free takes over an entry of the minimum count
  cp_hotrow_evict :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    first_valid && !first_hits && min_plus1 != pd_stats_pkg::HotCountWidth'(1));

endmodule

bind pd_hotrow pd_cover_hotrow u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .first_valid(first_valid),
  .first_hits (first_hits),
  .min_plus1  (min_plus1_q)
);
