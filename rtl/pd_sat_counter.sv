module pd_sat_counter #(
  parameter int unsigned CountWidth = 32,
  parameter int unsigned IncWidth   = 8
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  clear_i,
  input  logic [  IncWidth-1:0] inc_i,
  output logic [CountWidth-1:0] count_o
);

  localparam int unsigned HighWidth = CountWidth - IncWidth;

  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic [    IncWidth:0] low_sum;
  logic [ HighWidth-1:0] high_part;
  logic [ HighWidth-1:0] high_next;
  logic                  saturate;

  // split add
  // The increment is added to the low bits only, and the carry selects a
  // precomputed increment of the high bits. This keeps a 32-bit counter to
  // one short adder and a mux at the slow corner.
  assign low_sum   = {1'b0, count_q[IncWidth-1:0]} + {1'b0, inc_i};
  assign high_part = count_q[CountWidth-1:IncWidth];
  assign high_next = high_part + HighWidth'(1'b1);
  assign saturate  = low_sum[IncWidth] && (&high_part);

  // a clearing write meets an event: the event wins
  always_comb begin
    if (clear_i) begin
      count_d = CountWidth'(inc_i);
    end else if (saturate) begin
      count_d = '1;
    end else if (low_sum[IncWidth]) begin
      count_d = {high_next, low_sum[IncWidth-1:0]};
    end else begin
      count_d = {high_part, low_sum[IncWidth-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // never wraps, never loses a count
  a_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i |=> count_q >= $past(count_q))
  else $error("counter decreased without a clear");

  a_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && ({1'b0, count_q} + (CountWidth + 1)'(inc_i) < {1'b0, {CountWidth{1'b1}}})
    |=> count_q == $past(count_q) + CountWidth'($past(inc_i)))
  else $error("counter missed an increment");

  a_saturated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && ({1'b0, count_q} + (CountWidth + 1)'(inc_i) >= {1'b0, {CountWidth{1'b1}}})
    |=> count_q == '1)
  else $error("counter did not saturate");

  a_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> count_q == CountWidth'($past(inc_i)))
  else $error("clear did not keep the event");

  // verilog_format: on
`endif

endmodule
