module pd_trig_table_max
  import pd_pkg::*;
  import pd_trig_pkg::*;
#(
    localparam int unsigned NumPos = PdMaxCfg.NumSubch * NumLanes + 1,
    localparam int unsigned PosWidth = $clog2(NumPos + 1),
    localparam int unsigned ResultWidth = 5 * PosWidth + StateWidth + 2
) (
    input  logic                                                                 clk_i,
    input  logic [NumPos-1:0][MaxStates-1:0][NumBranches-1:0]                    cond_i,
    input  logic [NumPos-1:0][MaxStates-1:0][NumBranches-1:0][   PosWidth-1:0] prefix_i,
    input  logic [MaxStates-1:0][NumBranches-1:0]                                counter_ok_i,
    input  logic [MaxStates-1:0][NumBranches-1:0][PosWidth:0]                    occ_i,
    input  logic [MaxStates-1:0][NumBranches:0][MaxStates-1:0]                   next_i,
    input  logic [MaxStates-1:0][NumBranches:0]                                  fire_i,
    input  logic [MaxStates-1:0][NumBranches:0]                                  write_i,
    output logic [NumPos-1:0][MaxStates-1:0][ResultWidth-1:0]                    result_o,
    output logic [NumPos-1:0][MaxStates-1:0][ PosWidth+1:0]                      exit_o
);

  pd_trig_table #(
      .Cfg(PdMaxCfg)
  ) u_table (
      .clk_i       (clk_i),
      .cond_i      (cond_i),
      .prefix_i    (prefix_i),
      .counter_ok_i(counter_ok_i),
      .occ_i       (occ_i),
      .next_i      (next_i),
      .fire_i      (fire_i),
      .write_i     (write_i),
      .result_o    (result_o),
      .exit_o      (exit_o)
  );

endmodule
