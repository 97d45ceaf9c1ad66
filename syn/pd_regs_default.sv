// pd_regs of the default build, for a layout run of the unit alone. Its
// unit-window request registers carry a keep attribute, and in the unit alone
// they would be the nets of its output ports, whose names synthesis cannot
// keep, so those outputs are registered once more here.
module pd_regs_default (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  pd_pkg::pd_apb_req_t                                apb_req_i,
  output pd_pkg::pd_apb_rsp_t                                apb_rsp_o,
  output pd_pkg::pd_ctrl_t                               ctrl_o,
  output pd_pkg::pd_timing_t                             timing_o,
  output logic               [                63:0]      rule_enable_o,
  output logic               [                63:0]      margin_mask_o,
  output logic               [                23:0]      pretrig_depth_o,
  output logic                                           sw_trigger_o,
  output logic                                           rd_req_o,
  output logic               [                19:0]      rd_line_o,
  input  logic                                           rd_ack_i,
  input  logic               [               511:0]      rd_data_i,
  input  logic                                           capturing_i,
  input  logic                                           triggered_i,
  input  logic                                           done_i,
  input  logic                                           wrapped_i,
  input  logic                                           frozen_i,
  input  logic               [                19:0]      write_line_i,
  input  logic               [                19:0]      oldest_line_i,
  input  logic               [                19:0]      trig_line_i,
  input  logic               [                31:0]      trig_count_i,
  input  logic               [                31:0]      records_i,
  input  logic               [                31:0]      block_seq_i,
  input  logic                                           trigger_event_i,
  input  logic                                           done_event_i,
  input  pd_pkg::pd_itime_t                              stamp_itime_i,
  input  pd_pkg::pd_ts_t                                 stamp_ts_i,
  input  logic               [    pd_pkg::PdDefaultCfg.NumSubch-1:0][3:0] skid_drop_inc_i,
  input  logic               [    pd_pkg::PdDefaultCfg.NumSubch-1:0][7:0] trace_drop_inc_i,
  input  logic               [                 7:0]      side_drop_inc_i,
  input  logic                                           gap_event_i,
  input  logic               [pd_pkg::NumRules-1:0][7:0] viol_inc_i,
  input  logic               [                15:0]      skipped_inc_i,
  input  pd_pkg::pd_margin_t [pd_pkg::NumRules-1:0]      min_margin_i,
  output logic               [pd_pkg::NumRules-1:0]      min_clear_o,
  output pd_pkg::pd_ureg_req_t [pd_pkg::NumUnitWindows-1:0] unit_req_o,
  input  pd_pkg::pd_ureg_rsp_t [pd_pkg::NumUnitWindows-1:0] unit_rsp_i,
  input  logic                                           window_event_i,
  input  logic                                           drain_error_i,
  input  logic                                           ring_threshold_i,
  output logic                                           irq_o
);

  pd_pkg::pd_ureg_req_t [pd_pkg::NumUnitWindows-1:0] unit_req;

  pd_regs u_regs (
    .*,
    .unit_req_o(unit_req)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_req_o <= '0;
    end else begin
      unit_req_o <= unit_req;
    end
  end

endmodule
