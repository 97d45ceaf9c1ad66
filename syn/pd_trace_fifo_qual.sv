// The qualifier and trace FIFO of subchannel 0 of the default build, as the
// trace path connects them, for a run of the pair alone.
module pd_trace_fifo_qual #(
  localparam pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      capture_i,
  input  pd_pkg::pd_itime_t                         start_i,
  input  logic                                      codec_i,
  input  pd_pkg::pd_ureg_req_t                      ureg_req_i,
  output logic                 [              31:0] rdata_o,
  input  pd_pkg::pd_lanes_t                         lanes_i,
  input  pd_pkg::pd_drop_t                          drop_i,
  input  pd_pkg::pd_itime_t                         released_i,
  input  logic                                      load_i,
  input  pd_pkg::pd_itime_t                         load_itime_i,
  output pd_pkg::pd_rec_t      [pd_pkg::NumLanes:0] cmd_recs_o,
  output logic                 [pd_pkg::NumLanes:0] cmd_marks_o,
  output pd_pkg::pd_itime_t                         cmd_bound_o,
  input  logic                 [               2:0] cmd_credit_i,
  input  logic                                      cmd_ready_i,
  output pd_pkg::pd_rec_t                           skid_rec_o,
  output pd_pkg::pd_itime_t                         skid_bound_o,
  input  logic                                      skid_credit_i,
  output logic                 [               7:0] drop_inc_o,
  output logic                                      gap_event_o
);

  pd_pkg::pd_lanes_t qualified;

  pd_qualifier #(
    .Cfg  (Cfg),
    .Subch(0)
  ) u_qualifier (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .capture_i (capture_i),
    .lanes_i   (lanes_i),
    .lanes_o   (qualified),
    .ureg_req_i(ureg_req_i),
    .rdata_o   (rdata_o)
  );

  pd_trace_fifo #(
    .Cfg  (Cfg),
    .Subch(0)
  ) u_trace_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .capture_i    (capture_i),
    .start_i      (start_i),
    .codec_i      (codec_i),
    .lanes_i      (qualified),
    .drop_i       (drop_i),
    .released_i   (released_i),
    .load_i       (load_i),
    .load_itime_i (load_itime_i),
    .cmd_recs_o   (cmd_recs_o),
    .cmd_marks_o  (cmd_marks_o),
    .cmd_bound_o  (cmd_bound_o),
    .cmd_credit_i (cmd_credit_i),
    .cmd_ready_i  (cmd_ready_i),
    .skid_rec_o   (skid_rec_o),
    .skid_bound_o (skid_bound_o),
    .skid_credit_i(skid_credit_i),
    .drop_inc_o   (drop_inc_o),
    .gap_event_o  (gap_event_o)
  );

endmodule
