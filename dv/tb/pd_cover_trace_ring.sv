module pd_cover_trace_ring (
  input logic clk_i,
  input logic rst_ni,
  input logic trigger_mode_i,
  input logic wrapped_o,
  input logic frozen_o,
  input logic clamped_o
);

  logic wrapped_q;
  logic clamped_freeze;
  logic clamped_freeze_q;

  assign clamped_freeze = trigger_mode_i && frozen_o && clamped_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrapped_q        <= 1'b0;
      clamped_freeze_q <= 1'b0;
    end else begin
      wrapped_q        <= wrapped_o;
      clamped_freeze_q <= clamped_freeze;
    end
  end

  cp_ring_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wrapped_o && !wrapped_q);

  cp_freeze_clamped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clamped_freeze && !clamped_freeze_q);

endmodule

bind pd_trace_ring pd_cover_trace_ring u_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .trigger_mode_i(trigger_mode_i),
  .wrapped_o     (wrapped_o),
  .frozen_o      (frozen_o),
  .clamped_o     (clamped_o)
);
