module pd_trig_loop #(
    parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg,
    localparam int unsigned NumPos = Cfg.NumSubch * pd_pkg::NumLanes + 1,
    localparam int unsigned PosWidth = $clog2(NumPos + 1),
    localparam int unsigned ResultWidth = 5 * PosWidth + pd_trig_pkg::StateWidth + 2
) (
    input logic clk_i,
    input logic rst_ni,
    // the step and whether the next one is the first armed step
    input logic arm_i,
    input logic load_i,
    input logic [NumPos-1:0][pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches-1:0] cond_i,
    input logic [NumPos-1:0][pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches-1:0][PosWidth-1:0] prefix_i,
    input logic [NumPos-1:0][pd_trig_pkg::MaxStates-1:0][ResultWidth-1:0] result_i,
    // settings
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches-1:0][pd_trig_pkg::OccWidth:0] occ_i,
    input logic [pd_trig_pkg::NumBranches-1:0][PosWidth-1:0] load_needed_i,
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches-1:0][PosWidth-1:0] timeout_needed_i,
    input pd_trig_pkg::pd_trig_state_t [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches:0] next_i,
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches:0] fire_i,
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches:0] write_i,
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::TimeoutWidth-1:0] timeout_i,
    // results
    output pd_trig_pkg::pd_trig_state_t state_o,
    output logic trig_o,
    output logic armed_o,
    output logic writes_o,
    output logic writes_next_o,
    output logic [PosWidth-1:0] first_write_o,
    output pd_trig_pkg::pd_trig_state_t start_o,
    output pd_trig_pkg::pd_trig_state_t [pd_trig_pkg::NumBranches-1:0] start_next_o,
    output logic [NumPos-1:0] exit_at_o,
    output logic exit_branch_o,
    output logic timed_out_o
);

  import pd_pkg::*;
  import pd_trig_pkg::*;

  localparam int unsigned Last = NumPos - 1;
  localparam int unsigned ThrWidth = OccWidth + 1;

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [ThrWidth-1:0] thr_t;

  typedef struct packed {
    pos_t                   first_write;
    logic                   fire;
    logic                   write;
    pd_trig_state_t         state;
    pos_t [NumBranches-1:0] needed;
    pos_t [NumBranches-1:0] used;
  } result_t;

  function automatic pos_t saturate(thr_t value);
    return (value > thr_t'(NumPos)) ? pos_t'(NumPos) : pos_t'(value);
  endfunction

  // Carried counts: needed is the remaining count saturated above the step's
  // positions, and the full count of a state entered in the last step is
  // formed here from its count so far, off the exit search.
  pd_trig_state_t                    state_q;
  pos_t           [ NumBranches-1:0] needed_q;
  pos_t           [ NumBranches-1:0] used_q;
  thr_t           [ NumBranches-1:0] rest_q;
  logic                              fresh_q;
  logic           [TimeoutWidth-1:0] timer_q;
  logic                              reload_q;

  pd_trig_state_t                    state_d;
  pos_t           [ NumBranches-1:0] needed_d;
  pos_t           [ NumBranches-1:0] used_d;
  thr_t           [ NumBranches-1:0] rest_d;
  logic                              fresh_d;
  logic           [TimeoutWidth-1:0] timer_d;
  logic                              reload_d;
  logic                              fire_d;
  logic                              writes_d;
  pos_t                              first_write_d;
  logic           [      NumPos-1:0] take0;
  logic           [      NumPos-1:0] take1;
  logic                              exit_any;
  logic                              timed_out;

  always_comb begin
    pd_trig_pos_mask_t [ NumBranches-1:0] hit;
    pd_trig_pos_mask_t [ NumBranches-1:0] take;
    result_t                              landing;
    logic              [TimeoutWidth-1:0] timer;

    // first exit of the carried state
    hit = '0;
    for (int branch = 0; branch < NumBranches; branch++) begin
      for (int pos = 0; pos < NumPos; pos++) begin
        hit[branch][pos] = cond_i[pos][state_q][branch] &&
            prefix_i[pos][state_q][branch] == needed_q[branch];
      end
    end
    take     = exit_scan(hit);
    take0    = take[0][NumPos-1:0];
    take1    = take[1][NumPos-1:0];
    exit_any = |take0 || |take1;

    // the entry it lands on
    landing  = '0;
    for (int pos = 0; pos < NumPos; pos++) begin
      if (take0[pos]) begin
        landing |= result_i[pos][next_i[state_q][0]];
      end
      if (take1[pos]) begin
        landing |= result_i[pos][next_i[state_q][1]];
      end
    end

    // counts when the state stays
    for (int branch = 0; branch < NumBranches; branch++) begin
      thr_t base;
      base = fresh_q ? occ_i[state_q][branch] : rest_q[branch];
      rest_d[branch] = base - (thr_t'(used_q[branch]) + thr_t'(prefix_i[Last][state_q][branch]));
    end

    timer     = reload_q ? timeout_i[state_q] : timer_q;
    timed_out = !exit_any && timer == TimeoutWidth'(1);

    if (exit_any) begin
      state_d  = landing.state;
      needed_d = landing.needed;
      used_d   = landing.used;
      fresh_d  = 1'b1;
    end else if (timed_out) begin
      state_d  = next_i[state_q][NumBranches];
      needed_d = timeout_needed_i[state_q];
      used_d   = '0;
      fresh_d  = 1'b1;
    end else begin
      state_d = state_q;
      for (int branch = 0; branch < NumBranches; branch++) begin
        needed_d[branch] = saturate(rest_d[branch]);
      end
      used_d  = '0;
      fresh_d = 1'b0;
    end

    fire_d = arm_i && (|take0 && fire_i[state_q][0] || |take1 && fire_i[state_q][1] ||
                       exit_any && landing.fire || timed_out && fire_i[state_q][NumBranches]);
    writes_d = arm_i && (|take0 && write_i[state_q][0] || |take1 && write_i[state_q][1] ||
                         exit_any && landing.write || timed_out && write_i[state_q][NumBranches]);

    // first position that writes: the exit itself, then the landing's path
    first_write_d = landing.first_write;
    if (|take0 && write_i[state_q][0] || |take1 && write_i[state_q][1]) begin
      first_write_d = '0;
      for (int pos = 0; pos < NumPos; pos++) begin
        if (take0[pos] || take1[pos]) begin
          first_write_d |= pos_t'(pos);
        end
      end
    end else if (!exit_any) begin
      first_write_d = pos_t'(Last);
    end

    // A state entered in this step takes its timeout length at the start of
    // the next one, which keeps that table off the end of the exit search.
    reload_d = exit_any || timed_out;
    if (reload_d || timer == '0) begin
      timer_d = '0;
    end else begin
      timer_d = timer - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= '0;
      needed_q      <= '0;
      used_q        <= '0;
      rest_q        <= '0;
      fresh_q       <= 1'b0;
      timer_q       <= '0;
      reload_q      <= 1'b0;
      trig_o        <= 1'b0;
      armed_o       <= 1'b0;
      writes_o      <= 1'b0;
      start_o       <= '0;
      start_next_o  <= '0;
      exit_at_o     <= '0;
      exit_branch_o <= 1'b0;
      timed_out_o   <= 1'b0;
    end else begin
      trig_o        <= fire_d;
      armed_o       <= arm_i;
      writes_o      <= writes_d;
      start_o       <= state_q;
      start_next_o  <= next_i[state_q][NumBranches-1:0];
      exit_at_o     <= take0 | take1;
      exit_branch_o <= |take1;
      timed_out_o   <= timed_out;
      if (arm_i) begin
        state_q  <= state_d;
        needed_q <= needed_d;
        used_q   <= used_d;
        rest_q   <= rest_d;
        fresh_q  <= fresh_d;
        timer_q  <= timer_d;
        reload_q <= reload_d;
      end else if (load_i) begin
        // arming enters state 0 with fresh counts before the first armed step
        state_q  <= '0;
        needed_q <= load_needed_i;
        used_q   <= '0;
        rest_q   <= '0;
        fresh_q  <= 1'b1;
        timer_q  <= '0;
        reload_q <= 1'b1;
      end
    end
  end

  assign state_o       = state_q;
  assign writes_next_o = writes_d;
  assign first_write_o = first_write_d;

`ifndef SYNTHESIS
  ap_exit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take0 | take1));

  ap_state_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(state_q) < Cfg.TrigStates);

  // a state that stays still needs at least one more occurrence
  ap_near_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_i && !exit_any |-> needed_d != '0);
`endif

endmodule
