module pd_cover_packer (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        codec_i,
  input logic        sync_now,
  input logic [31:0] sync_seq_q
);

  // the first block's context is all zeros, so only a later block counts
  cp_sync_context :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sync_now && codec_i && sync_seq_q != '0);

endmodule

bind pd_packer pd_cover_packer u_cover (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .codec_i   (codec_i),
  .sync_now  (sync_now),
  .sync_seq_q(sync_seq_q)
);
