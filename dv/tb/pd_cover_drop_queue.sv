module pd_cover_drop_queue #(
  parameter int unsigned Depth = 8
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic [$clog2(Depth+1)-1:0] count_q
);

  cp_drop_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) == Depth);

endmodule

bind pd_drop_queue pd_cover_drop_queue #(
    .Depth(Depth)
) u_cover (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .count_q(count_q)
);
