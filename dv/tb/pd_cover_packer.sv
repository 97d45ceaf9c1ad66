module pd_cover_packer #(
  parameter int unsigned NumRecs = 12
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic               codec_i,
  input logic               sync_now,
  input logic               crossing,
  input logic [NumRecs-1:0] take,
  input logic [NumRecs-1:0] rest,
  input logic               finish,
  input logic               limit_next_q,
  input logic               pad,
  input logic [       31:0] sync_seq_q
);

  // the first block's context is all zeros, so only a later block counts
  cp_sync_context :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sync_now && codec_i && sync_seq_q != '0);

  // a clock that ends a block and takes the rest of its bundle behind the
  // next block's sync record, with the codec context
  cp_crossing_finish :
  cover property (@(posedge clk_i) disable iff (!rst_ni) crossing && codec_i && finish);

  // the sync record alone behind the block end, no record fitting after it
  cp_crossing_sync_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni) crossing && (take & rest) == '0);

  // a block end held to the next clock because the ring ends capture there
  cp_limit_pad :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pad && limit_next_q && !crossing);

endmodule

bind pd_packer pd_cover_packer #(
    .NumRecs(NumRecs)
) u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .codec_i     (codec_i),
  .sync_now    (sync_now),
  .crossing    (crossing),
  .take        (take),
  .rest        (rest),
  .finish      (finish),
  .limit_next_q(limit_next_q),
  .pad         (pad),
  .sync_seq_q  (sync_seq_q)
);
