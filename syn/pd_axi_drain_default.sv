// pd_axi_drain of the default build, for a synthesis run of the unit alone.
// The ports are left unregistered, so the port delays of syn/pd_top.sdc time
// the logic between the buffer's, the registers' and the bus's registers and
// the drain's own.
module pd_axi_drain_default (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  pd_pkg::pd_ureg_req_t         ureg_req_i,
  output pd_pkg::pd_ureg_rsp_t         ureg_rsp_o,
  input  logic                         axi_mode_i,
  input  logic                         start_i,
  input  logic                         capturing_i,
  input  logic                 [ 19:0] write_line_i,
  input  logic                         open_dirty_i,
  input  logic                         clamped_i,
  output logic                         fifo_mode_o,
  output logic                 [ 17:0] ring_blocks_o,
  output logic                         stage_valid_o,
  output logic                 [ 19:0] stage_line_o,
  input  logic                         stage_ready_i,
  input  logic                         stage_data_valid_i,
  input  logic                 [511:0] stage_data_i,
  output logic                         hold_o,
  output logic                         drain_hold_o,
  output logic                         flush_o,
  output pd_pkg::pd_axi_req_t          axi_req_o,
  input  pd_pkg::pd_axi_rsp_t          axi_rsp_i,
  output logic                         error_event_o,
  output logic                         threshold_event_o
);

  pd_axi_drain #(
    .Cfg(pd_pkg::PdDefaultCfg)
  ) u_drain (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ureg_req_i        (ureg_req_i),
    .ureg_rsp_o        (ureg_rsp_o),
    .axi_mode_i        (axi_mode_i),
    .start_i           (start_i),
    .capturing_i       (capturing_i),
    .write_line_i      (write_line_i),
    .open_dirty_i      (open_dirty_i),
    .clamped_i         (clamped_i),
    .fifo_mode_o       (fifo_mode_o),
    .ring_blocks_o     (ring_blocks_o),
    .stage_valid_o     (stage_valid_o),
    .stage_line_o      (stage_line_o),
    .stage_ready_i     (stage_ready_i),
    .stage_data_valid_i(stage_data_valid_i),
    .stage_data_i      (stage_data_i),
    .hold_o            (hold_o),
    .drain_hold_o      (drain_hold_o),
    .flush_o           (flush_o),
    .axi_req_o         (axi_req_o),
    .axi_rsp_i         (axi_rsp_i),
    .error_event_o     (error_event_o),
    .threshold_event_o (threshold_event_o)
  );

endmodule
