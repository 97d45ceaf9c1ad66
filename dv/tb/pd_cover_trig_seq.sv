module pd_cover_trig_seq #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg,
  localparam int unsigned NumPos = Cfg.NumSubch * pd_pkg::NumLanes + 1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic arm_i,
  input logic reload_q,
  input pd_trig_pkg::pd_trig_state_t state_q,
  input logic [pd_trig_pkg::TimeoutWidth-1:0] timer_q,
  input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::TimeoutWidth-1:0] timeout_i,
  input logic [NumPos-1:0][pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches-1:0] cond_i,
  input logic [NumPos-1:0] take0,
  input logic exit_any
);

  import pd_trig_pkg::*;

  logic                    both_conditions;
  logic [TimeoutWidth-1:0] timer;

  // branch 0 taken by the carried state where branch 1's condition holds too
  always_comb begin
    both_conditions = 1'b0;
    for (int pos = 0; pos < NumPos; pos++) begin
      if (take0[pos] && cond_i[pos][state_q][1]) begin
        both_conditions = 1'b1;
      end
    end
  end

  // step timer as the loop starts it
  assign timer = reload_q ? timeout_i[state_q] : timer_q;

  cp_trig_both_branches :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arm_i && both_conditions);

  cp_trig_timeout_branch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    arm_i && timer == TimeoutWidth'(1) && exit_any);

endmodule

bind pd_trig_loop pd_cover_trig_seq #(
    .Cfg(Cfg)
) u_cover (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .arm_i    (arm_i),
  .reload_q (reload_q),
  .state_q  (state_q),
  .timer_q  (timer_q),
  .timeout_i(timeout_i),
  .cond_i   (cond_i),
  .take0    (take0),
  .exit_any (exit_any)
);
