module pd_cover_trace_fifo (
  input logic clk_i,
  input logic rst_ni,
  input logic capture_i,
  input logic push_ready,
  input logic skid_take_i
);

  cp_trace_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) capture_i && !push_ready);

  cp_gap_skid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skid_take_i);

endmodule

bind pd_trace_fifo pd_cover_trace_fifo u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .capture_i  (capture_i),
  .push_ready (push_ready),
  .skid_take_i(skid_take)
);
