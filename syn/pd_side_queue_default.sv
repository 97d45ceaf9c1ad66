// pd_side_queue of the default build, for a synthesis run of the unit alone.
// The ports are left unregistered, so the port delays of syn/pd_top.sdc time
// the paths from the senders' registers and into the merger's leaves.
module pd_side_queue_default #(
  localparam pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
  localparam int unsigned     ViolOut    = 2,
  localparam int unsigned     CreditBits = $clog2(ViolOut + 1)
) (
  input  logic                                                          clk_i,
  input  logic                                                          rst_ni,
  input  logic                                                          capture_i,
  input  pd_pkg::pd_viol_t  [Cfg.NumSubch-1:0][pd_pkg::NumLanes:0]      viol_i,
  input  pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                          viol_wm_i,
  input  pd_pkg::pd_rec_t                                               tl_rec_i,
  input  pd_pkg::pd_itime_t                                             now_i,
  input  pd_pkg::pd_ts_t                                                stamp_ts_i,
  input  logic                                                          sw_trigger_i,
  input  pd_pkg::pd_rec_t                                               seq_trig_rec_i,
  input  pd_pkg::pd_itime_t                                             seq_trig_bound_i,
  input  pd_pkg::pd_rec_t                                               stats_rec_i,
  input  pd_pkg::pd_itime_t                                             stats_bound_i,
  output logic                                                          stats_ready_o,
  input  pd_pkg::pd_rec_t   [Cfg.NumSubch-1:0]                          skid_recs_i,
  input  pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                          skid_bound_i,
  output logic              [Cfg.NumSubch-1:0]                          skid_credit_o,
  output pd_pkg::pd_rec_t   [Cfg.NumSubch-1:0][ViolOut-1:0]             viol_recs_o,
  output pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                          viol_bound_o,
  input  logic              [Cfg.NumSubch-1:0][CreditBits-1:0]          viol_credit_i,
  output pd_pkg::pd_rec_t                                               side_rec_o,
  output pd_pkg::pd_itime_t                                             side_bound_o,
  input  logic                                                          side_credit_i,
  output logic              [             7:0]                          drop_inc_o,
  output logic                                                          gap_event_o
);

  pd_side_queue #(
    .Cfg    (Cfg),
    .ViolOut(ViolOut)
  ) u_side_queue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .capture_i       (capture_i),
    .viol_i          (viol_i),
    .viol_wm_i       (viol_wm_i),
    .tl_rec_i        (tl_rec_i),
    .now_i           (now_i),
    .stamp_ts_i      (stamp_ts_i),
    .sw_trigger_i    (sw_trigger_i),
    .seq_trig_rec_i  (seq_trig_rec_i),
    .seq_trig_bound_i(seq_trig_bound_i),
    .stats_rec_i     (stats_rec_i),
    .stats_bound_i   (stats_bound_i),
    .stats_ready_o   (stats_ready_o),
    .skid_recs_i     (skid_recs_i),
    .skid_bound_i    (skid_bound_i),
    .skid_credit_o   (skid_credit_o),
    .viol_recs_o     (viol_recs_o),
    .viol_bound_o    (viol_bound_o),
    .viol_credit_i   (viol_credit_i),
    .side_rec_o      (side_rec_o),
    .side_bound_o    (side_bound_o),
    .side_credit_i   (side_credit_i),
    .drop_inc_o      (drop_inc_o),
    .gap_event_o     (gap_event_o)
  );

endmodule
