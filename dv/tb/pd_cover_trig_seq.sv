module pd_cover_trig_seq #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg,
  localparam int unsigned NumPos = Cfg.NumSubch * pd_pkg::NumLanes + 1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic e_arm_q,
  input logic armed_q,
  input logic reload_q,
  input pd_trig_pkg::pd_trig_state_t state_q,
  input logic [pd_trig_pkg::TimeoutWidth-1:0] timer_q,
  input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::TimeoutWidth-1:0] timeout_q,
  input logic [NumPos-1:0][pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches-1:0] e_cond_q,
  input logic [NumPos-1:0][1:0] take_code,
  input pd_trig_pkg::pd_trig_state_t [NumPos-1:0] take_from
);

  import pd_trig_pkg::*;

  logic                    both_conditions;
  logic                    branch_taken;
  logic [TimeoutWidth-1:0] timer;

  always_comb begin
    both_conditions = 1'b0;
    branch_taken    = 1'b0;
    for (int pos = 0; pos < NumPos; pos++) begin
      if (take_code[pos] == TakeBranch0 && e_cond_q[pos][take_from[pos]][1]) begin
        both_conditions = 1'b1;
      end
      if (take_code[pos] == TakeBranch0 || take_code[pos] == TakeBranch1) begin
        branch_taken = 1'b1;
      end
    end
  end

  // step timer as the sequencer's walk starts it
  always_comb begin
    if (e_arm_q && !armed_q) begin
      timer = timeout_q[0];
    end else if (reload_q) begin
      timer = timeout_q[state_q];
    end else begin
      timer = timer_q;
    end
  end

  cp_trig_both_branches :
  cover property (@(posedge clk_i) disable iff (!rst_ni) both_conditions);

  cp_trig_timeout_branch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    e_arm_q && timer == TimeoutWidth'(1) && branch_taken);

endmodule

bind pd_trig_seq pd_cover_trig_seq #(
    .Cfg(Cfg)
) u_cover (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .e_arm_q  (e_arm_q),
  .armed_q  (armed_q),
  .reload_q (reload_q),
  .state_q  (state_q),
  .timer_q  (timer_q),
  .timeout_q(timeout_q),
  .e_cond_q (e_cond_q),
  .take_code(take_code),
  .take_from(take_from)
);
