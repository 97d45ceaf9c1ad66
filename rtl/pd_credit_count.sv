module pd_credit_count #(
  parameter  int unsigned Depth       = 4,
  parameter  int unsigned SendWidth   = 1,
  parameter  int unsigned ReturnWidth = 1,
  // credits that the next clock's send needs
  parameter  int unsigned Need        = 1,
  // whether the credits returned in the clock count for the next send
  parameter  bit          UseReturn   = 1'b1,
  localparam int unsigned CountWidth  = $clog2(Depth + 1)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [  SendWidth-1:0] sent_i,
  input  logic [ReturnWidth-1:0] return_i,
  output logic [ CountWidth-1:0] avail_o,
  output logic                   enough_o
);

  // Credits left once this clock's records and returns are counted, which is
  // what a record loaded in this clock may be sent against in the next.
  logic [CountWidth-1:0] credit_q;

  assign avail_o = credit_q - CountWidth'(sent_i) + CountWidth'(return_i);

  // The credits held after this clock's send are known from registers, so
  // the returned count meets only a narrow compare on its way to the
  // sender's load enables.
  logic [CountWidth-1:0] held;

  assign held     = credit_q - CountWidth'(sent_i);
  assign enough_o = 32'(held) >= Need || (UseReturn && 32'(return_i) >= Need - 32'(held));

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

  ap_enough :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enough_o == (32'(UseReturn ? avail_o : held) >= Need));

  ap_within_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(credit_q) - 32'(sent_i) + 32'(return_i) <= Depth);
`endif

endmodule
