// pd_trace_buffer of the default build (256 KiB in 32 macros), for a layout
// run of the unit alone. Inputs are registered, as the packer, the register
// block and the drain drive them from registers (the drain's staged-line
// request through a few gates).
module pd_trace_buffer_default (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  pd_pkg::pd_ctrl_t                             ctrl_i,
  input  logic             [                     23:0] pretrig_depth_i,
  input  logic                                         fifo_mode_i,
  input  logic             [                     17:0] ring_blocks_i,
  input  pd_pkg::pd_line_t [pd_pkg::LinesPerClock-1:0] lines_i,
  input  pd_pkg::pd_line_t                             open_line_i,
  input  logic             [                      5:0] line_pos_i,
  input  logic             [                     31:0] block_seq_i,
  input  logic                                         block_start_i,
  input  logic             [                     31:0] block_count_i,
  input  logic                                         block_end_i,
  input  logic                                         trigger_i,
  input  logic             [                     31:0] trigger_count_i,
  input  logic             [                      5:0] trigger_pos_i,
  input  logic             [                     31:0] records_i,
  input  logic                                         drain_hold_i,
  output logic                                         start_o,
  output logic                                         capturing_o,
  output logic                                         trigger_settled_o,
  output logic                                         discard_o,
  input  logic                                         rd_req_i,
  input  logic             [                     19:0] rd_line_i,
  output logic                                         rd_ack_o,
  output logic             [                    511:0] rd_data_o,
  output logic                                         triggered_o,
  output logic                                         done_o,
  output logic                                         wrapped_o,
  output logic                                         frozen_o,
  output logic                                         open_dirty_o,
  output logic                                         clamped_o,
  output logic             [                     19:0] write_line_o,
  output logic             [                     19:0] oldest_line_o,
  output logic             [                     19:0] trig_line_o,
  output logic             [                     31:0] trig_count_o,
  output logic                                         trigger_event_o,
  output logic                                         done_event_o,
  input  logic                                         stage_req_i,
  input  logic             [                     19:0] stage_line_i,
  output logic                                         stage_grant_o,
  output logic             [                    511:0] stage_data_o
);

  pd_pkg::pd_ctrl_t                             ctrl_q;
  logic             [                     23:0] pretrig_depth_q;
  logic                                         fifo_mode_q;
  logic             [                     17:0] ring_blocks_q;
  pd_pkg::pd_line_t [pd_pkg::LinesPerClock-1:0] lines_q;
  pd_pkg::pd_line_t                             open_line_q;
  logic             [                      5:0] line_pos_q;
  logic             [                     31:0] block_seq_q;
  logic                                         block_start_q;
  logic             [                     31:0] block_count_q;
  logic                                         block_end_q;
  logic                                         trigger_q;
  logic             [                     31:0] trigger_count_q;
  logic             [                      5:0] trigger_pos_q;
  logic             [                     31:0] records_q;
  logic                                         drain_hold_q;
  logic                                         rd_req_q;
  logic             [                     19:0] rd_line_q;
  logic                                         stage_req_q;
  logic             [                     19:0] stage_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q          <= '0;
      pretrig_depth_q <= '0;
      fifo_mode_q     <= 1'b0;
      ring_blocks_q   <= '0;
      lines_q         <= '0;
      open_line_q     <= '0;
      line_pos_q      <= '0;
      block_seq_q     <= '0;
      block_start_q   <= 1'b0;
      block_count_q   <= '0;
      block_end_q     <= 1'b0;
      trigger_q       <= 1'b0;
      trigger_count_q <= '0;
      trigger_pos_q   <= '0;
      records_q       <= '0;
      drain_hold_q    <= 1'b0;
      rd_req_q        <= 1'b0;
      rd_line_q       <= '0;
      stage_req_q     <= 1'b0;
      stage_line_q    <= '0;
    end else begin
      ctrl_q          <= ctrl_i;
      pretrig_depth_q <= pretrig_depth_i;
      fifo_mode_q     <= fifo_mode_i;
      ring_blocks_q   <= ring_blocks_i;
      lines_q         <= lines_i;
      open_line_q     <= open_line_i;
      line_pos_q      <= line_pos_i;
      block_seq_q     <= block_seq_i;
      block_start_q   <= block_start_i;
      block_count_q   <= block_count_i;
      block_end_q     <= block_end_i;
      trigger_q       <= trigger_i;
      trigger_count_q <= trigger_count_i;
      trigger_pos_q   <= trigger_pos_i;
      records_q       <= records_i;
      drain_hold_q    <= drain_hold_i;
      rd_req_q        <= rd_req_i;
      rd_line_q       <= rd_line_i;
      stage_req_q     <= stage_req_i;
      stage_line_q    <= stage_line_i;
    end
  end

  pd_trace_buffer #(
    .Cfg(pd_pkg::PdDefaultCfg)
  ) u_buffer (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ctrl_i           (ctrl_q),
    .pretrig_depth_i  (pretrig_depth_q),
    .fifo_mode_i      (fifo_mode_q),
    .ring_blocks_i    (ring_blocks_q),
    .lines_i          (lines_q),
    .open_line_i      (open_line_q),
    .line_pos_i       (line_pos_q),
    .block_seq_i      (block_seq_q),
    .block_start_i    (block_start_q),
    .block_count_i    (block_count_q),
    .block_end_i      (block_end_q),
    .trigger_i        (trigger_q),
    .trigger_count_i  (trigger_count_q),
    .trigger_pos_i    (trigger_pos_q),
    .records_i        (records_q),
    .drain_hold_i     (drain_hold_q),
    .start_o          (start_o),
    .capturing_o      (capturing_o),
    .trigger_settled_o(trigger_settled_o),
    .discard_o        (discard_o),
    .rd_req_i         (rd_req_q),
    .rd_line_i        (rd_line_q),
    .rd_ack_o         (rd_ack_o),
    .rd_data_o        (rd_data_o),
    .triggered_o      (triggered_o),
    .done_o           (done_o),
    .wrapped_o        (wrapped_o),
    .frozen_o         (frozen_o),
    .open_dirty_o     (open_dirty_o),
    .clamped_o        (clamped_o),
    .write_line_o     (write_line_o),
    .oldest_line_o    (oldest_line_o),
    .trig_line_o      (trig_line_o),
    .trig_count_o     (trig_count_o),
    .trigger_event_o  (trigger_event_o),
    .done_event_o     (done_event_o),
    .stage_req_i      (stage_req_q),
    .stage_line_i     (stage_line_q),
    .stage_grant_o    (stage_grant_o),
    .stage_data_o     (stage_data_o)
  );

endmodule
