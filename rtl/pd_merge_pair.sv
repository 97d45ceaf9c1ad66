module pd_merge_pair #(
  parameter int unsigned Depth = 2
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  pd_pkg::pd_rec_t   a_rec_i,
  input  pd_pkg::pd_itime_t a_bound_i,
  output logic              a_take_o,
  input  pd_pkg::pd_rec_t   b_rec_i,
  input  pd_pkg::pd_itime_t b_bound_i,
  output logic              b_take_o,
  output pd_pkg::pd_rec_t   out_rec_o,
  output pd_pkg::pd_itime_t out_bound_o,
  input  logic              out_take_i
);

  import pd_pkg::*;

  localparam int unsigned TagWidth = $bits(pd_class_e) + $bits(pd_subch_t);
  localparam int unsigned KeyWidth = ITimeWidth + TagWidth;

  typedef logic [KeyWidth-1:0] key_t;

  // lowest key each side may still show, its bound when nothing is shown
  key_t      low_a;
  key_t      low_b;
  logic      a_lower;
  pd_itime_t low_itime;

  assign low_a = a_rec_i.valid ? {a_rec_i.itime, a_rec_i.cls, a_rec_i.subch}
                               : {a_bound_i, TagWidth'(0)};
  assign low_b = b_rec_i.valid ? {b_rec_i.itime, b_rec_i.cls, b_rec_i.subch}
                               : {b_bound_i, TagWidth'(0)};
  assign a_lower = low_a <= low_b;
  assign low_itime = a_lower ? low_a[KeyWidth-1-:ITimeWidth] : low_b[KeyWidth-1-:ITimeWidth];

  // pick, ties to A
  logic    pick_a;
  logic    pick_b;
  logic    room;
  logic    shown;
  pd_rec_t head;
  logic    [$clog2(Depth+1)-1:0] count;

  assign pick_a   = a_rec_i.valid && a_lower;
  assign pick_b   = b_rec_i.valid && !pick_a && low_b <= low_a;
  assign a_take_o = pick_a && room;
  assign b_take_o = pick_b && room;

  // Room is judged on the registered count, so the take of the leaf behind
  // stays off the pick path.
  pd_fifo #(
    .T    (pd_rec_t),
    .Depth(Depth)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(pick_a || pick_b),
    .push_ready_o(room),
    .push_data_i (pick_a ? a_rec_i : b_rec_i),
    .pop_valid_o (shown),
    .pop_ready_i (out_take_i),
    .pop_data_o  (head),
    .count_o     (count)
  );

  logic unused_count;
  assign unused_count = ^count;

  assign out_rec_o = shown ? head : '0;
  assign out_bound_o = shown ? head.itime : low_itime;

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2);
  end

  ap_take_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take_i |-> out_rec_o.valid);

  ap_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pick_a && pick_b));

  ap_shown_after_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> !out_rec_o.valid || out_rec_o.itime >= $past(
    out_bound_o
  ));

  ap_a_after_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !a_rec_i.valid |=> !a_rec_i.valid || a_rec_i.itime >= $past(
    a_bound_i
  ));

  ap_b_after_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !b_rec_i.valid |=> !b_rec_i.valid || b_rec_i.itime >= $past(
    b_bound_i
  ));

  // pushes leave in key order
  key_t last_key_q;
  logic last_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_key_q   <= '0;
    end else if (a_take_o || b_take_o) begin
      last_valid_q <= 1'b1;
      last_key_q   <= a_take_o ? low_a : low_b;
    end
  end

  ap_pushed_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (a_take_o || b_take_o) && last_valid_q |-> (a_take_o ? low_a : low_b) >= last_key_q);
`endif

endmodule
