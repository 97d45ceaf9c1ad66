module tb_fv_fifo;

  localparam int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  logic push_valid;
  logic pop_ready;
  int   push_bias;
  int   pop_bias;
  int   full_clocks;
  int   pops;

  fv_fifo #(
    .Depth(3)
  ) u_depth3 (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .push_valid_i(push_valid),
    .pop_ready_i (pop_ready)
  );

  fv_fifo #(
    .Depth(4)
  ) u_depth4 (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .push_valid_i(push_valid),
    .pop_ready_i (pop_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    if (rst_n && !u_depth4.push_ready) begin
      full_clocks++;
    end
    if (rst_n && u_depth4.pop) begin
      pops++;
    end
  end

  initial begin
    rst_n       = 1'b0;
    push_valid  = 1'b0;
    pop_ready   = 1'b0;
    full_clocks = 0;
    pops        = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // change the balance of pushes and pops every 256 clocks
      if (cycle % 256 == 0) begin
        push_bias = $urandom_range(10, 90);
        pop_bias  = $urandom_range(10, 90);
      end
      // one reset in mid-run
      rst_n      = (cycle != Cycles / 2);
      push_valid = $urandom_range(99) < push_bias;
      pop_ready  = $urandom_range(99) < pop_bias;
      @(negedge clk);
    end
    if (full_clocks == 0 || pops < Cycles / 10) begin
      $error("stimulus too weak: %0d full clocks, %0d pops", full_clocks, pops);
    end
    $display("tb_fv_fifo: %0d clocks, %0d pops, %0d full clocks", Cycles, pops, full_clocks);
    $finish;
  end

endmodule
