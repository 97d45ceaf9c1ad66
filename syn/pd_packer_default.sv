// pd_packer of the default build, for a synthesis run of the unit alone.
// Inputs are registered as the merger and the trace buffer drive them.
module pd_packer_default (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  pd_pkg::pd_rec_t  [  pd_pkg::NumMergeOut-1:0] in_recs_i,
  input  logic                                         in_valid_i,
  output logic                                         in_ready_o,
  input  logic                                         capturing_i,
  input  logic                                         codec_i,
  input  logic                                         trigger_settled_i,
  input  logic                                         discard_i,
  output pd_pkg::pd_line_t [pd_pkg::LinesPerClock-1:0] lines_o,
  output pd_pkg::pd_line_t                             open_line_o,
  output logic             [                     31:0] records_o,
  output logic             [                     31:0] records_kept_o,
  output logic             [                     31:0] block_seq_o,
  output logic             [                      5:0] line_pos_o,
  output logic                                         block_start_o,
  output logic             [                     31:0] block_count_o,
  output logic                                         block_end_o,
  output logic                                         trigger_o,
  output logic             [                     31:0] trigger_count_o,
  output logic             [                      5:0] trigger_pos_o
);

  pd_pkg::pd_rec_t [pd_pkg::NumMergeOut-1:0] in_recs_q;
  logic                                      in_valid_q;
  logic                                      capturing_q;
  logic                                      codec_q;
  logic                                      trigger_settled_q;
  logic                                      discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_recs_q         <= '0;
      in_valid_q        <= 1'b0;
      capturing_q       <= 1'b0;
      codec_q           <= 1'b0;
      trigger_settled_q <= 1'b0;
      discard_q         <= 1'b0;
    end else begin
      in_recs_q         <= in_recs_i;
      in_valid_q        <= in_valid_i;
      capturing_q       <= capturing_i;
      codec_q           <= codec_i;
      trigger_settled_q <= trigger_settled_i;
      discard_q         <= discard_i;
    end
  end

  pd_packer #(
    .Cfg(pd_pkg::PdDefaultCfg)
  ) u_packer (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .in_recs_i        (in_recs_q),
    .in_valid_i       (in_valid_q),
    .in_ready_o       (in_ready_o),
    .capturing_i      (capturing_q),
    .codec_i          (codec_q),
    .trigger_settled_i(trigger_settled_q),
    .discard_i        (discard_q),
    .hold_i           (1'b0),
    .flush_i          (1'b0),
    .lines_o          (lines_o),
    .open_line_o      (open_line_o),
    .records_o        (records_o),
    .records_kept_o   (records_kept_o),
    .block_seq_o      (block_seq_o),
    .line_pos_o       (line_pos_o),
    .block_start_o    (block_start_o),
    .block_count_o    (block_count_o),
    .block_end_o      (block_end_o),
    .trigger_o        (trigger_o),
    .trigger_count_o  (trigger_count_o),
    .trigger_pos_o    (trigger_pos_o)
  );

endmodule
