// pd_topk at k = 64 with the hot-row pair, the widest, for a synthesis run of
// the unit alone. Inputs are registered as pd_stats registers them.
module pd_topk_k64 (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              in_valid_i,
    input  pd_stats_pkg::pd_hot_pair_t        in_pair_i,
    input  logic                              freeze_i,
    input  logic                              clear_i,
    output pd_stats_pkg::pd_hot_pair_t [63:0] store_o,
    output logic                       [ 6:0] fill_o,
    output logic                              frozen_o,
    output logic                              ready_o,
    output logic                              inexact_o,
    output logic                              busy_o,
    output logic                              missed_o
);

  logic                       in_valid_q;
  pd_stats_pkg::pd_hot_pair_t in_pair_q;
  logic                       freeze_q;
  logic                       clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_pair_q  <= '0;
      freeze_q   <= 1'b0;
      clear_q    <= 1'b0;
    end else begin
      in_valid_q <= in_valid_i;
      in_pair_q  <= in_pair_i;
      freeze_q   <= freeze_i;
      clear_q    <= clear_i;
    end
  end

  pd_topk #(
      .pair_t     (pd_stats_pkg::pd_hot_pair_t),
      .SignedValue(1'b0),
      .K          (64),
      .VictimDepth(8)
  ) u_topk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(in_valid_q),
      .in_pair_i (in_pair_q),
      .freeze_i  (freeze_q),
      .clear_i   (clear_q),
      .store_o   (store_o),
      .fill_o    (fill_o),
      .frozen_o  (frozen_o),
      .ready_o   (ready_o),
      .inexact_o (inexact_o),
      .busy_o    (busy_o),
      .missed_o  (missed_o)
  );

endmodule
