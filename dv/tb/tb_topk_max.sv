module tb_topk_max;

  tb_topk #(
    .K          (64),
    .VictimDepth(8),
    .SignedValue(1'b0)
  ) u_tb ();

endmodule
