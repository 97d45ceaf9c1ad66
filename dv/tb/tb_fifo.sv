module tb_fifo;

  localparam int unsigned NumFifos = 3;
  localparam int unsigned Depths[NumFifos] = '{1, 3, 4};
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned Clocks = 20000;

  typedef struct packed {
    logic [3:0]  tag;
    logic [27:0] payload;
  } item_t;

  logic clk;
  logic rst_n;
  int errors;
  int clock;
  int phase_rate;
  logic force_push;

  int pushes[NumFifos];
  int pops[NumFifos];
  int full_refusals[NumFifos];

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  for (genvar fifo = 0; fifo < NumFifos; fifo++) begin : g_fifo
    localparam int unsigned Depth = Depths[fifo];

    logic                        push_valid;
    logic                        push_ready;
    item_t                       push_data;
    logic                        pop_valid;
    logic                        pop_ready;
    item_t                       pop_data;
    logic  [$clog2(Depth+1)-1:0] count;
    item_t                       model      [$];

    pd_fifo #(
      .T    (item_t),
      .Depth(Depth)
    ) u_fifo (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
    );

    // check the state after the last edge, then drive the next one
    always @(negedge clk) begin
      if (!rst_n) begin
        model.delete();
        if ($time > 0 && (push_ready !== 1'b1 || pop_valid !== 1'b0 || count !== '0)) begin
          errors++;
          $error("fifo %0d: not empty in reset", fifo);
        end
      end else begin
        if (count !== model.size() || push_ready !== (model.size() < Depth)
            || pop_valid !== (model.size() != 0)) begin
          errors++;
          $error("fifo %0d clock %0d: count %0d ready %b valid %b, model holds %0d", fifo, clock,
                 count, push_ready, pop_valid, model.size());
        end else if (pop_valid && pop_data !== model[0]) begin
          errors++;
          $error("fifo %0d clock %0d: head %h, expected %h", fifo, clock, pop_data, model[0]);
        end
      end

      push_valid = force_push || $urandom_range(0, 99) < phase_rate;
      pop_ready  = $urandom_range(0, 99) >= phase_rate - 20;
      push_data  = item_t'({fifo[3:0], 28'($urandom)});
      if (rst_n) begin
        int size;
        size = model.size();
        if (size != 0 && pop_ready) begin
          void'(model.pop_front());
          pops[fifo]++;
        end
        if (push_valid && size < Depth) begin
          model.push_back(push_data);
          pushes[fifo]++;
        end else if (push_valid) begin
          full_refusals[fifo]++;
        end
      end
    end
  end

  initial begin
    errors     = 0;
    phase_rate = 50;
    force_push = 1'b0;
    rst_n      = 1'b0;
    for (int fifo = 0; fifo < NumFifos; fifo++) begin
      pushes[fifo]        = 0;
      pops[fifo]          = 0;
      full_refusals[fifo] = 0;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (clock = 0; clock < Clocks; clock++) begin
      @(posedge clk);
      if (clock % 200 == 0) phase_rate = $urandom_range(10, 95);
      force_push = 1'b0;
      // reset between edges, with a push at the first edge after it
      if (clock % 5000 == 2500) begin
        #2;
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #2;
        rst_n      = 1'b1;
        force_push = 1'b1;
      end
    end

    for (int fifo = 0; fifo < NumFifos; fifo++) begin
      $display("tb_fifo: depth %0d, %0d pushes, %0d pops, %0d pushes refused while full",
               Depths[fifo], pushes[fifo], pops[fifo], full_refusals[fifo]);
      if (pushes[fifo] == 0 || pops[fifo] == 0 || full_refusals[fifo] == 0) begin
        errors++;
        $error("fifo %0d: traffic did not reach both full and empty", fifo);
      end
    end
    if (errors != 0) $fatal(1, "tb_fifo: %0d errors", errors);
    $display("tb_fifo: PASS");
    $finish;
  end

endmodule
