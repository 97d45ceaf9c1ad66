module fv_fifo #(
  parameter int unsigned Depth    = 4,
  parameter int unsigned TagWidth = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic push_valid_i,
  input logic pop_ready_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [CountWidth-1:0] count_t;

  // every push carries its sequence number, so a pop shows whether a tag was
  // lost, repeated or taken out of order
  tag_t   push_tag_q;
  tag_t   pop_tag_q;
  logic   push_ready;
  logic   pop_valid;
  tag_t   pop_data;
  count_t count;
  logic   push;
  logic   pop;

  pd_fifo #(
    .T    (tag_t),
    .Depth(Depth)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready),
    .push_data_i (push_tag_q),
    .pop_valid_o (pop_valid),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data),
    .count_o     (count)
  );

  assign push = push_valid_i && push_ready;
  assign pop  = pop_valid && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_tag_q <= '0;
      pop_tag_q  <= '0;
    end else begin
      if (push) begin
        push_tag_q <= push_tag_q + 1'b1;
      end
      if (pop) begin
        pop_tag_q <= pop_tag_q + 1'b1;
      end
    end
  end

  // head seen in the last clock without a pop
  logic held_q;
  tag_t held_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_data_q <= '0;
    end else begin
      held_q      <= pop_valid && !pop_ready_i;
      held_data_q <= pop_data;
    end
  end

  tag_t in_flight;

  assign in_flight = push_tag_q - pop_tag_q;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!pop_valid || pop_data == pop_tag_q);
      assert (count == count_t'(in_flight) && 32'(in_flight) <= Depth);
      assert (push_ready == (32'(count) < Depth));
      assert (pop_valid == (count != '0));
      assert (!held_q || (pop_valid && pop_data == held_data_q));
    end
  end
`else
  ap_pop_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid |-> pop_data == pop_tag_q);

  ap_count_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count == count_t'(in_flight) && 32'(in_flight) <= Depth);

  ap_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready == (32'(count) < Depth));

  ap_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid == (count != '0));

  ap_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid && !pop_ready_i |=> pop_valid && pop_data == $past(
    pop_data
  ));
`endif

endmodule
