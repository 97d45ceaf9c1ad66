// pd_fifo with the 32-bit item of tb_fifo, for a run of that testbench on
// the synthesized netlist
module pd_fifo_d4 (
  input  logic        clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic        push_valid_i,
  output logic        push_ready_o,
  input  logic [31:0] push_data_i,
  output logic        pop_valid_o,
  input  logic        pop_ready_i,
  output logic [31:0] pop_data_o,
  output logic [ 2:0] count_o
);

  pd_fifo #(
    .T    (logic [31:0]),
    .Depth(4)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data_o),
    .count_o     (count_o)
  );

endmodule
