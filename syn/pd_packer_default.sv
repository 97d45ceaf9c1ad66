// pd_packer of the default build, for a synthesis run of the unit alone. The
// ports are left unregistered, so the port delays of syn/pd_top.sdc time the
// logic between the merger's and the buffer's registers and the packer's own.
module pd_packer_default (
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,
  input  pd_pkg::pd_rec_t  [          pd_pkg::NumMergeOut-1:0] in_recs_i,
  input  logic                                                   in_valid_i,
  output logic                                                   in_ready_o,
  input  logic                                                   capturing_i,
  input  logic                                                   intake_i,
  input  pd_pkg::pd_itime_t                                      now_i,
  input  pd_pkg::pd_itime_t                                      in_bound_i,
  input  logic                                                   codec_i,
  input  logic                                                   trigger_settled_i,
  input  logic             [                               31:0] limit_block_i,
  input  logic                                                   hold_i,
  input  logic                                                   flush_i,
  output pd_pkg::pd_line_t [        pd_pkg::LinesPerClock-1:0] lines_o,
  output pd_pkg::pd_line_t                                       open_line_o,
  output logic [pd_pkg::BufferBanks-1:0]                         bank_write_o,
  output logic [pd_pkg::BufferBanks-1:0][pd_pkg::LinesPerClock:0] bank_select_o,
  output logic [pd_pkg::BufferBanks-1:0][7:0]                    bank_addr_o,
  output logic             [                               11:0] fill_line_o,
  output logic             [                               31:0] records_o,
  output logic             [                               31:0] block_seq_o,
  output logic             [                                5:0] line_pos_o,
  output logic                                                   block_start_o,
  output logic             [                               31:0] block_count_o,
  output logic                                                   block_end_o,
  output logic                                                   trigger_o,
  output logic             [                               31:0] trigger_count_o,
  output logic             [                                5:0] trigger_pos_o,
  output logic                                                   stop_passed_o
);

  pd_packer #(
    .Cfg(pd_pkg::PdDefaultCfg)
  ) u_packer (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .in_recs_i        (in_recs_i),
    .in_valid_i       (in_valid_i),
    .in_ready_o       (in_ready_o),
    .capturing_i      (capturing_i),
    .intake_i         (intake_i),
    .now_i            (now_i),
    .in_bound_i       (in_bound_i),
    .codec_i          (codec_i),
    .trigger_settled_i(trigger_settled_i),
    .limit_block_i    (limit_block_i),
    .hold_i           (hold_i),
    .flush_i          (flush_i),
    .lines_o          (lines_o),
    .open_line_o      (open_line_o),
    .bank_write_o     (bank_write_o),
    .bank_select_o    (bank_select_o),
    .bank_addr_o      (bank_addr_o),
    .fill_line_o      (fill_line_o),
    .records_o        (records_o),
    .block_seq_o      (block_seq_o),
    .line_pos_o       (line_pos_o),
    .block_start_o    (block_start_o),
    .block_count_o    (block_count_o),
    .block_end_o      (block_end_o),
    .trigger_o        (trigger_o),
    .trigger_count_o  (trigger_count_o),
    .trigger_pos_o    (trigger_pos_o),
    .stop_passed_o    (stop_passed_o)
  );

endmodule
