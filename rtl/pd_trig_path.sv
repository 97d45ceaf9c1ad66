module pd_trig_path #(
    parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg,
    localparam int unsigned NumPos = Cfg.NumSubch * pd_pkg::NumLanes + 1,
    localparam int unsigned PosWidth = $clog2(NumPos + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // the loop's step
    input logic armed_i,
    input pd_trig_pkg::pd_trig_state_t start_i,
    input pd_trig_pkg::pd_trig_state_t [pd_trig_pkg::NumBranches-1:0] start_next_i,
    input logic [NumPos-1:0] exit_at_i,
    input logic exit_branch_i,
    input logic timed_out_i,
    input logic [NumPos-1:0][pd_trig_pkg::MaxStates-1:0][PosWidth+1:0] exit_i,
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches:0][pd_trig_pkg::MaxStates-1:0] next_i,
    // the branch taken at every position and the state it was taken from
    output logic [NumPos-1:0][1:0] take_code_o,
    output pd_trig_pkg::pd_trig_state_t [NumPos-1:0] take_from_o
);

  import pd_pkg::*;
  import pd_trig_pkg::*;

  localparam int unsigned Last = NumPos - 1;
  localparam int unsigned NumStates = Cfg.TrigStates;
  localparam int unsigned Split = NumPos / 2;

  typedef logic [PosWidth-1:0] pos_t;

  typedef struct packed {
    logic stays;
    logic branch;
    pos_t at;
  } exit_t;

  // the table's exits, one clock behind the loop
  exit_t [NumPos-1:0][MaxStates-1:0] exit_q;

  always_ff @(posedge clk_i) begin
    exit_q <= exit_i;
  end

  // The step's path is walked forwards from the entry that the carried state
  // lands on. An entry on the path leaves its state at its first exit, where
  // the state entered next joins the path.
  function automatic logic leaves(exit_t entry, int unsigned pos, int unsigned branch);
    return !entry.stays && int'(entry.at) == pos && int'(entry.branch) == branch;
  endfunction

  // The loop registers both targets of its start state, so the entry it
  // lands on is a decode here and not a selection among the settings.
  logic [MaxStates-1:0] landing;

  always_comb begin
    landing = '0;
    for (int target = 0; target < NumStates; target++) begin
      landing[target] = start_next_i[exit_branch_i] == pd_trig_state_t'(target);
    end
  end

  logic [NumPos-1:0][MaxStates-1:0]                  on_early;
  logic [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] leave_early;

  always_comb begin
    on_early    = '0;
    leave_early = '0;
    for (int pos = 0; pos < Split; pos++) begin
      for (int state = 0; state < NumStates; state++) begin
        for (int branch = 0; branch < NumBranches; branch++) begin
          for (int after = 0; after < pos; after++) begin
            if (on_early[after][state] && leaves(exit_q[after][state], pos, branch)) begin
              leave_early[pos][state][branch] = 1'b1;
            end
          end
        end
      end
      for (int target = 0; target < NumStates; target++) begin
        on_early[pos][target] = exit_at_i[pos] && landing[target];
        for (int state = 0; state < NumStates; state++) begin
          for (int branch = 0; branch < NumBranches; branch++) begin
            if (leave_early[pos][state][branch] && next_i[state][branch][target]) begin
              on_early[pos][target] = 1'b1;
            end
          end
        end
      end
    end
  end

  logic           [MaxStates-1:0]                              landing_late_q;
  exit_t          [NumPos-1:0][MaxStates-1:0]                  exit_late_q;
  logic           [NumPos-1:0][MaxStates-1:0]                  on_late_q;
  logic           [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] leave_late_q;
  logic                                                        armed_late_q;
  pd_trig_state_t                                              start_late_q;
  logic           [NumPos-1:0]                                 exit_at_late_q;
  logic                                                        exit_branch_late_q;
  logic                                                        timed_out_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_late_q <= 1'b0;
    end else begin
      armed_late_q <= armed_i;
    end
  end

  always_ff @(posedge clk_i) begin
    landing_late_q     <= landing;
    exit_late_q        <= exit_q;
    on_late_q          <= on_early;
    leave_late_q       <= leave_early;
    start_late_q       <= start_i;
    exit_at_late_q     <= exit_at_i;
    exit_branch_late_q <= exit_branch_i;
    timed_out_late_q   <= timed_out_i;
  end

  logic           [NumPos-1:0][MaxStates-1:0]                  on_late;
  logic           [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] leave_late;
  logic           [NumPos-1:0][          1:0]                  take_code;
  pd_trig_state_t [NumPos-1:0]                                 take_from;

  always_comb begin
    on_late    = on_late_q;
    leave_late = leave_late_q;
    for (int pos = Split; pos < NumPos; pos++) begin
      for (int state = 0; state < NumStates; state++) begin
        for (int branch = 0; branch < NumBranches; branch++) begin
          for (int after = 0; after < pos; after++) begin
            if (on_late[after][state] && leaves(exit_late_q[after][state], pos, branch)) begin
              leave_late[pos][state][branch] = 1'b1;
            end
          end
        end
      end
      for (int target = 0; target < NumStates; target++) begin
        on_late[pos][target] = exit_at_late_q[pos] && landing_late_q[target];
        for (int state = 0; state < NumStates; state++) begin
          for (int branch = 0; branch < NumBranches; branch++) begin
            if (leave_late[pos][state][branch] && next_i[state][branch][target]) begin
              on_late[pos][target] = 1'b1;
            end
          end
        end
      end
    end

    // the branch taken at each position
    take_code = '0;
    take_from = '0;
    for (int pos = 0; pos < NumPos; pos++) begin
      logic [StateWidth-1:0] from;
      logic                  any0;
      logic                  any1;
      from = exit_at_late_q[pos] ? start_late_q : '0;
      any0 = exit_at_late_q[pos] && !exit_branch_late_q;
      any1 = exit_at_late_q[pos] && exit_branch_late_q;
      for (int state = 0; state < NumStates; state++) begin
        if (|leave_late[pos][state]) begin
          from |= pd_trig_state_t'(state);
        end
        any0 |= leave_late[pos][state][0];
        any1 |= leave_late[pos][state][1];
      end
      if (armed_late_q && any0) begin
        take_code[pos] = TakeBranch0;
      end else if (armed_late_q && any1) begin
        take_code[pos] = TakeBranch1;
      end
      take_from[pos] = from;
    end
    if (armed_late_q && timed_out_late_q) begin
      take_code[Last] = TakeTimeout;
      take_from[Last] = start_late_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_code_o <= '0;
    end else begin
      take_code_o <= take_code;
    end
  end

  always_ff @(posedge clk_i) begin
    take_from_o <= take_from;
  end

`ifndef SYNTHESIS
  // one state is on the path at each position, so at most one leaves there
  for (genvar pos = 0; pos < NumPos; pos++) begin : g_checks
    ap_one_leaves :
    assert property (@(posedge clk_i) disable iff (!rst_ni) armed_late_q |-> $onehot0(
        {exit_at_late_q[pos], leave_late[pos]}
    ));
  end
`endif

endmodule
