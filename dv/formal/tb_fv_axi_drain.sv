module tb_fv_axi_drain;

  localparam int unsigned Sessions = 12;
  localparam int unsigned Clocks = 1500;

  logic                        clk;
  logic                        rst_n;
  pd_pkg::pd_ureg_req_t        ureg_req;
  logic                        axi_mode;
  logic                        start;
  logic                        capturing;
  logic                 [19:0] write_line;
  logic                        open_dirty;
  logic                        stage_ready;
  logic                        stage_return;
  logic                        aw_ready;
  logic                        w_ready;
  logic                        b_valid;
  logic                 [ 1:0] b_resp;
  logic                 [ 5:0] watch;
  int                          bursts;
  int                          okay_moves;
  int                          b_bias;
  int                          full_clocks;

  fv_axi_drain u_harness (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .ureg_req_i   (ureg_req),
    .axi_mode_i   (axi_mode),
    .start_i      (start),
    .capturing_i  (capturing),
    .write_line_i (write_line),
    .open_dirty_i (open_dirty),
    .clamped_i    (1'b0),
    .stage_ready_i(stage_ready),
    .stage_return_i(stage_return),
    .aw_ready_i   (aw_ready),
    .w_ready_i    (w_ready),
    .b_valid_i    (b_valid),
    .b_resp_i     (b_resp),
    .watch_i      (watch)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.u_drain.outstanding_q == 6'd32) begin
      full_clocks++;
    end
    if (rst_n && u_harness.aw_fire) begin
      bursts++;
    end
    if (rst_n && u_harness.moved && !u_harness.start_q) begin
      okay_moves++;
    end
  end

  // bus side and staging, drawn anew every clock
  task automatic drive_bus(int ready_bias);
    aw_ready    = $urandom_range(99) < ready_bias;
    w_ready     = $urandom_range(99) < ready_bias;
    stage_ready  = $urandom_range(99) < 80;
    stage_return = $urandom_range(99) < 80;
    b_valid     = 1'b0;
    b_resp      = 2'b00;
    #0;
    if (u_harness.axi_req.b_ready && u_harness.aw_count_q != u_harness.b_count_q &&
        u_harness.w_last_count_q != u_harness.b_count_q && $urandom_range(
        99
      ) < 40) begin
      b_valid = 1'b1;
      b_resp  = ($urandom_range(199) == 0) ? 2'b10 : 2'b00;
    end
  endtask

  task automatic write_reg(input logic [9:0] addr, input logic [31:0] data);
    ureg_req       = '0;
    ureg_req.write = 1'b1;
    ureg_req.addr  = addr;
    ureg_req.wdata = data;
    drive_bus(100);
    @(negedge clk);
    ureg_req = '0;
  endtask

  // software reads the ring up to WRITE_PTR
  task automatic follow(bit now);
    ureg_req = '0;
    if (now) begin
      ureg_req.write = 1'b1;
      ureg_req.addr = 10'd5;
      ureg_req.wdata = {
        u_harness.u_drain.write_lap_q, 1'b0, 24'(u_harness.u_drain.write_off_q), 6'd0
      };
    end
  endtask

  initial begin
    rst_n       = 1'b0;
    ureg_req    = '0;
    axi_mode    = 1'b0;
    start       = 1'b0;
    capturing   = 1'b0;
    write_line  = '0;
    open_dirty  = 1'b0;
    watch       = 6'($urandom);
    bursts      = 0;
    okay_moves  = 0;
    b_bias      = 40;
    full_clocks = 0;
    drive_bus(100);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int session = 0; session < Sessions; session++) begin
      int ready_bias;
      int fifo;
      int line_bias;
      ready_bias = $urandom_range(30, 100);
      // some sessions hold the responses back until 32 bursts are out
      b_bias     = (session % 3 == 1) ? 1 : 40;
      fifo       = $urandom_range(1);
      line_bias  = $urandom_range(2, 25);
      write_reg(10'd0, 32'(fifo));
      write_reg(10'd1, 32'($urandom_range(15)) << 12);
      write_reg(10'd3, 32'($urandom_range(1, 3)) << 12);
      write_reg(10'd6, ($urandom_range(1) != 0) ? 32'($urandom_range(20, 60)) : 32'd0);
      for (int cycle = 0; u_harness.u_drain.busy; cycle++) begin
        if (cycle == 20000) begin
          $fatal(1, "drain still busy 20000 clocks after the end of capture");
        end
        follow(1'b1);
        drive_bus(ready_bias);
        @(negedge clk);
      end
      // the buffer's start, its line count and capturing change in one clock
      ureg_req   = '0;
      axi_mode   = 1'b1;
      start      = 1'b1;
      capturing  = 1'b1;
      write_line = '0;
      drive_bus(ready_bias);
      @(negedge clk);
      start = 1'b0;
      for (int cycle = 0; cycle < Clocks; cycle++) begin
        if (!u_harness.u_drain.hold_o && $urandom_range(99) < line_bias) begin
          write_line = write_line + 20'($urandom_range(1, 2));
        end
        open_dirty = $urandom_range(1);
        // software keeps up with the fifo mode most of the time
        follow(fifo != 0 && $urandom_range(99) < 5);
        drive_bus(ready_bias);
        @(negedge clk);
      end
      ureg_req   = '0;
      capturing  = 1'b0;
      open_dirty = 1'b0;
      for (int cycle = 0; cycle < 400 && u_harness.u_drain.busy; cycle++) begin
        follow(fifo != 0);
        drive_bus(100);
        @(negedge clk);
      end
      // one reset between sessions
      if (session == Sessions / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    if (bursts < 100 || okay_moves == 0 || full_clocks == 0) begin
      $error("stimulus too weak: %0d bursts, %0d pointer moves, %0d clocks at 32 bursts", bursts,
             okay_moves, full_clocks);
    end
    $display(
      "tb_fv_axi_drain: %0d sessions, %0d bursts, %0d pointer moves, %0d clocks at 32 bursts",
      Sessions, bursts, okay_moves, full_clocks);
    $finish;
  end

endmodule
