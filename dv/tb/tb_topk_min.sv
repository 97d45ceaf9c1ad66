module tb_topk_min;

  tb_topk #(
    .K          (4),
    .VictimDepth(2),
    .SignedValue(1'b0)
  ) u_tb ();

endmodule
