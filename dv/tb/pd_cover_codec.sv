module pd_cover_codec (
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input pd_pkg::pd_rec_t [pd_pkg::NumLanes:0] out_recs_o
);

  typedef enum logic [2:0] {
    KindNext = 3'd1,
    KindCol  = 3'd2,
    KindActn = 3'd3,
    KindActf = 3'd4,
    KindCmds = 3'd5,
    KindCmdf = 3'd6,
    KindRun  = 3'd7
  } kind_e;

  logic [7:0] kind_seen;

  always_comb begin
    kind_seen = '0;
    for (int index = 0; index <= pd_pkg::NumLanes; index++) begin
      if (out_recs_o[index].valid) begin
        kind_seen[out_recs_o[index].data[7:5]] = 1'b1;
      end
    end
  end

  cp_codec_next :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kind_seen[KindNext]);

  cp_codec_col :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kind_seen[KindCol]);

  cp_codec_actn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kind_seen[KindActn]);

  cp_codec_actf :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kind_seen[KindActf]);

  cp_codec_cmds :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kind_seen[KindCmds]);

  cp_codec_cmdf :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kind_seen[KindCmdf]);

  cp_codec_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kind_seen[KindRun]);

endmodule

bind pd_codec pd_cover_codec u_cover (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .out_recs_o(out_recs_o)
);
