module pd_credit_count #(
  parameter  int unsigned Depth       = 4,
  parameter  int unsigned SendWidth   = 1,
  parameter  int unsigned ReturnWidth = 1,
  localparam int unsigned CountWidth  = $clog2(Depth + 1)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [  SendWidth-1:0] sent_i,
  input  logic [ReturnWidth-1:0] return_i,
  output logic [ CountWidth-1:0] avail_o
);

  // Credits left once this clock's records and returns are counted, which is
  // what a record loaded in this clock may be sent against in the next.
  logic [CountWidth-1:0] credit_q;

  assign avail_o = credit_q - CountWidth'(sent_i) + CountWidth'(return_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CountWidth'(Depth);
    end else begin
      credit_q <= avail_o;
    end
  end

`ifndef SYNTHESIS
  ap_sent_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(sent_i) <= 32'(credit_q));

  ap_within_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(credit_q) - 32'(sent_i) + 32'(return_i) <= Depth);
`endif

endmodule
