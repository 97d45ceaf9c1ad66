// pd_axi_drain of the default build, for a synthesis run of the unit alone.
// Inputs are registered as the trace buffer, the registers and the bus drive
// them. The buffer grants a line read in the clock of the request when the
// line's bank is free, which a registered bank-free input stands for here.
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
  output logic                         stage_req_o,
  output logic                 [ 19:0] stage_line_o,
  input  logic                         stage_free_i,
  input  logic                 [511:0] stage_data_i,
  output logic                         hold_o,
  output logic                         drain_hold_o,
  output logic                         flush_o,
  output pd_pkg::pd_axi_req_t          axi_req_o,
  input  pd_pkg::pd_axi_rsp_t          axi_rsp_i,
  output logic                         error_event_o,
  output logic                         threshold_event_o
);

  pd_pkg::pd_ureg_req_t         ureg_req_q;
  logic                         axi_mode_q;
  logic                         start_q;
  logic                         capturing_q;
  logic                 [ 19:0] write_line_q;
  logic                         open_dirty_q;
  logic                         clamped_q;
  logic                         stage_free_q;
  logic                 [511:0] stage_data_q;
  pd_pkg::pd_axi_rsp_t          axi_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ureg_req_q   <= '0;
      axi_mode_q   <= 1'b0;
      start_q      <= 1'b0;
      capturing_q  <= 1'b0;
      write_line_q <= '0;
      open_dirty_q <= 1'b0;
      clamped_q    <= 1'b0;
      stage_free_q <= 1'b0;
      stage_data_q <= '0;
      axi_rsp_q    <= '0;
    end else begin
      ureg_req_q   <= ureg_req_i;
      axi_mode_q   <= axi_mode_i;
      start_q      <= start_i;
      capturing_q  <= capturing_i;
      write_line_q <= write_line_i;
      open_dirty_q <= open_dirty_i;
      clamped_q    <= clamped_i;
      stage_free_q <= stage_free_i;
      stage_data_q <= stage_data_i;
      axi_rsp_q    <= axi_rsp_i;
    end
  end

  pd_axi_drain #(
    .Cfg(pd_pkg::PdDefaultCfg)
  ) u_drain (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ureg_req_i       (ureg_req_q),
    .ureg_rsp_o       (ureg_rsp_o),
    .axi_mode_i       (axi_mode_q),
    .start_i          (start_q),
    .capturing_i      (capturing_q),
    .write_line_i     (write_line_q),
    .open_dirty_i     (open_dirty_q),
    .clamped_i        (clamped_q),
    .fifo_mode_o      (fifo_mode_o),
    .ring_blocks_o    (ring_blocks_o),
    .stage_req_o      (stage_req_o),
    .stage_line_o     (stage_line_o),
    .stage_grant_i    (stage_req_o && stage_free_q),
    .stage_data_i     (stage_data_q),
    .hold_o           (hold_o),
    .drain_hold_o     (drain_hold_o),
    .flush_o          (flush_o),
    .axi_req_o        (axi_req_o),
    .axi_rsp_i        (axi_rsp_q),
    .error_event_o    (error_event_o),
    .threshold_event_o(threshold_event_o)
  );

endmodule
