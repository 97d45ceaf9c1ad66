module pd_cover_topk (
  input logic clk_i,
  input logic rst_ni,
  input logic take,
  input logic full,
  input logic front
);

  cp_topk_replace_min :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take && full && front);

endmodule

bind pd_topk pd_cover_topk u_cover (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .take  (take),
  .full  (full),
  .front (front)
);
