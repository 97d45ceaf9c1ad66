module pd_cover_codec (
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input pd_pkg::pd_rec_t [pd_pkg::NumLanes+1:0] out_recs_o,
  input logic                                 format_move,
  input logic                                 a_valid_q,
  input logic                                 due_passed,
  input logic                                 flush_q,
  input pd_pkg::pd_codec_run_t                held_q,
  input pd_pkg::pd_codec_run_t                held_next,
  input logic                [3:0]            coded_count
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
    for (int index = 0; index <= pd_pkg::NumLanes + 1; index++) begin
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

  // runs across bundles and each way a held run closes
  cp_codec_run_held_on :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    format_move && a_valid_q && held_q.valid && held_next.valid && held_next.count > held_q.count);

  cp_codec_run_due :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    format_move && !a_valid_q && due_passed && held_q.count > 5'd1);

  cp_codec_run_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    format_move && flush_q && !due_passed && held_q.valid);

  cp_codec_run_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    format_move && held_q.valid && held_q.count == 5'(pd_pkg::RunMembers - 1) && !held_next.valid);

  cp_codec_seven_records :
  cover property (@(posedge clk_i) disable iff (!rst_ni) format_move && coded_count == 4'd7);

endmodule

bind pd_codec pd_cover_codec u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .out_recs_o (out_recs_o),
  .format_move(format_move),
  .a_valid_q  (a_valid_q),
  .due_passed (due_passed),
  .flush_q    (flush_q),
  .held_q     (held_q),
  .held_next  (held_next),
  .coded_count(4'(coded_count))
);
