// pd_merger of the default build, for a synthesis run of the unit alone.
// Inputs are registered as the trace path's sources register them.
module pd_merger_default #(
  localparam pd_pkg::pd_cfg_t Cfg       = pd_pkg::PdDefaultCfg,
  localparam int unsigned     NumLeaves = 2 * Cfg.NumSubch + 1,
  localparam int unsigned     SendMax   = pd_pkg::CmdSendMax,
  localparam int unsigned     MergeOut  = pd_pkg::merge_out(Cfg.NumSubch)
) (
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,
  input  pd_pkg::pd_rec_t   [          NumLeaves-1:0][SendMax-1:0] src_recs_i,
  input  pd_pkg::pd_itime_t [          NumLeaves-1:0]              src_bound_i,
  input  pd_pkg::pd_itime_t                                        trig_bound_i,
  output logic              [          NumLeaves-1:0][        2:0] src_credit_o,
  output pd_pkg::pd_rec_t   [           MergeOut-1:0]              out_recs_o,
  output logic                                                     out_valid_o,
  input  logic                                                     out_ready_i,
  output pd_pkg::pd_itime_t                                        out_bound_o
);

  pd_pkg::pd_rec_t   [NumLeaves-1:0][SendMax-1:0] src_recs_q;
  pd_pkg::pd_itime_t [NumLeaves-1:0]              src_bound_q;
  pd_pkg::pd_itime_t                              trig_bound_q;
  logic                                           out_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_recs_q  <= '0;
      src_bound_q <= '0;
      trig_bound_q <= '0;
      out_ready_q <= 1'b0;
    end else begin
      src_recs_q  <= src_recs_i;
      src_bound_q <= src_bound_i;
      trig_bound_q <= trig_bound_i;
      out_ready_q <= out_ready_i;
    end
  end

  pd_merger #(
    .Cfg    (Cfg),
    .ViolOut(2)
  ) u_merger (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .src_recs_i  (src_recs_q),
    .src_bound_i (src_bound_q),
    .trig_bound_i(trig_bound_q),
    .src_credit_o(src_credit_o),
    .out_recs_o  (out_recs_o),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_q),
    .out_bound_o (out_bound_o)
  );

endmodule
