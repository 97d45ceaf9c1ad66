module pd_cover_axi_drain (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       aw_valid,
  input logic       aw_ready,
  input logic       b_valid,
  input logic       b_ready,
  input logic [1:0] b_resp,
  input logic       flush_o
);

  localparam int unsigned MaxOutstanding = 32;
  localparam int unsigned StallClocks = 16;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic [7:0] acked_q;
  logic [7:0] stall_q;
  logic       flush_q;
  logic       aw_done;
  logic       b_done;

  assign aw_done = aw_valid && aw_ready;
  assign b_done  = b_valid && b_ready;

  // bursts whose AW handshake is done and whose B is not, and AWVALID stalls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_q <= '0;
      stall_q <= '0;
      flush_q <= 1'b0;
    end else begin
      acked_q <= acked_q + 8'(aw_done) - 8'(b_done);
      if (aw_valid && !aw_ready) begin
        stall_q <= (stall_q == 8'hff) ? stall_q : stall_q + 8'd1;
      end else begin
        stall_q <= '0;
      end
      flush_q <= flush_o;
    end
  end

  // a burst counts from the clock in which AWVALID rises for it
  cp_axi_outstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    int'(acked_q) + int'(aw_valid) == MaxOutstanding);

  cp_axi_awready_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid && !aw_ready && int'(stall_q) == StallClocks - 1);

  cp_axi_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_done && b_resp == RespSlverr);

  cp_axi_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_o && !flush_q);

endmodule

bind pd_axi_drain pd_cover_axi_drain u_cover (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .aw_valid(axi_req_o.aw_valid),
  .aw_ready(axi_rsp_i.aw_ready),
  .b_valid (axi_rsp_i.b_valid),
  .b_ready (axi_req_o.b_ready),
  .b_resp  (axi_rsp_i.b.resp),
  .flush_o (flush_o)
);
