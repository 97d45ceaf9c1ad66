// Directed and random bring-up of pd_topk against a sorted list of the
// distinct pairs taken. Plusargs: pairs (per run), runs, span (value range of
// the random pairs), worst (pairs of the worst-case stream).
module tb_topk;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned NumUnits = 4;
  localparam int unsigned Ks[NumUnits] = '{4, 32, 64, 5};
  localparam int unsigned Depths[NumUnits] = '{2, 8, 8, 2};

  typedef struct packed {
    logic [31:0] value;
    logic [15:0] tag;
  } pair_t;

  logic clk;
  logic rst_n;
  int   errors;
  int   done_units;

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit
    localparam int unsigned K = Ks[unit];
    localparam int unsigned Depth = Depths[unit];
    localparam int unsigned FillWidth = $clog2(K + 1);

    logic                  in_valid;
    pair_t                 in_pair;
    logic                  freeze;
    logic                  clear;
    pair_t [        K-1:0] store;
    logic  [FillWidth-1:0] fill;
    logic                  frozen;
    logic                  ready;
    logic                  inexact;
    logic                  busy;
    logic                  missed;

    pair_t                 taken        [$];
    int                    busy_count;
    int                    missed_count;
    int                    missed_sent;

    pd_topk #(
        .pair_t     (pair_t),
        .SignedValue(1'b0),
        .K          (K),
        .VictimDepth(Depth)
    ) u_topk (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .in_valid_i(in_valid),
        .in_pair_i (in_pair),
        .freeze_i  (freeze),
        .clear_i   (clear),
        .store_o   (store),
        .fill_o    (fill),
        .frozen_o  (frozen),
        .ready_o   (ready),
        .inexact_o (inexact),
        .busy_o    (busy),
        .missed_o  (missed)
    );

    always @(posedge clk) begin
      if (rst_n && busy) busy_count++;
      if (rst_n && missed) missed_count++;
    end

    // the K smallest distinct pairs taken so far
    function automatic void take(pair_t pair);
      int position;
      position = 0;
      while (position < taken.size() && taken[position] < pair) position++;
      if (position < taken.size() && taken[position] == pair) return;
      taken.insert(position, pair);
      if (taken.size() > K) void'(taken.pop_back());
    endfunction

    task automatic offer(pair_t pair);
      in_valid = 1'b1;
      in_pair  = pair;
      if (!frozen) take(pair);
      else missed_sent++;
      @(negedge clk);
      in_valid = 1'b0;
    endtask

    task automatic request_freeze();
      freeze = 1'b1;
      @(negedge clk);
      freeze = 1'b0;
    endtask

    task automatic request_clear();
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
      taken.delete();
      busy_count   = 0;
      missed_count = 0;
      missed_sent  = 0;
    endtask

    task automatic check_report(string name, logic expect_inexact);
      int waited;
      // busy_o and missed_o follow their pair by a clock
      @(negedge clk);
      waited = 1;
      while (!ready) begin
        @(negedge clk);
        waited++;
        if (waited > 4 * Depth + 8) begin
          errors++;
          $error("unit %0d %s: report not ready after %0d clocks", unit, name, waited);
          return;
        end
      end
      if (int'(fill) != taken.size()) begin
        errors++;
        $error("unit %0d %s: %0d entries, expected %0d", unit, name, fill, taken.size());
      end
      for (int entry = 0; entry < taken.size() && entry < int'(fill); entry++) begin
        if (store[entry] !== taken[entry]) begin
          errors++;
          $error("unit %0d %s: entry %0d is %0d/%h, expected %0d/%h", unit, name, entry,
                 store[entry].value, store[entry].tag, taken[entry].value, taken[entry].tag);
        end
      end
      if (inexact !== expect_inexact) begin
        errors++;
        $error("unit %0d %s: inexact %b, expected %b", unit, name, inexact, expect_inexact);
      end
      if (missed_count != missed_sent || busy_count != 0) begin
        errors++;
        $error("unit %0d %s: %0d missed and %0d busy, expected %0d and 0", unit, name,
               missed_count, busy_count, missed_sent);
      end
    endtask

    // the worked example of the thesis section 3.4.2.1
    task automatic run_example();
      int unsigned values[9] = '{593, 989, 54, 625, 995, 5, 999, 100, 4};
      logic [15:0] expected[4] = '{16'hFF09, 16'hFF06, 16'hFF03, 16'hFF08};
      request_clear();
      foreach (values[index]) offer('{value: values[index], tag: 16'hFF01 + 16'(index)});
      request_freeze();
      check_report("example", 1'b0);
      for (int entry = 0; entry < 4; entry++) begin
        if (store[entry].tag !== expected[entry]) begin
          errors++;
          $error("unit %0d example: tag %0d is %h, expected %h", unit, entry, store[entry].tag,
                 expected[entry]);
        end
      end
      $display("unit %0d example: tags %h %h %h %h", unit, store[0].tag, store[1].tag,
               store[2].tag, store[3].tag);
    endtask

    task automatic run_stream(string name, int pairs, bit worst);
      request_clear();
      for (int index = 0; index < pairs; index++) begin
        int unsigned value;
        if (!worst) value = index;
        else if (index == 0) value = 0;
        else value = 2000000000 - (index - 1);
        offer('{value: value, tag: 16'(index)});
      end
      request_freeze();
      check_report(name, 1'b0);
      $display(
          "unit %0d %s stream, k = %0d, victim banks of %0d, %0d pairs: %0d busy, %0d missed, inexact %b",
          unit, name, K, Depth, pairs, busy_count, missed_count, inexact);
    endtask

    task automatic run_random(int runs, int pairs, int span);
      for (int run = 0; run < runs; run++) begin
        int gap_rate;
        int late;
        gap_rate = $urandom_range(0, 3) * 20;
        late     = $urandom_range(0, 1) ? $urandom_range(1, 6) : 0;
        request_clear();
        for (int index = 0; index < pairs; index++) begin
          if ($urandom_range(0, 99) < gap_rate) @(negedge clk);
          offer('{value: $urandom_range(0, span), tag: 16'($urandom_range(0, 7))});
        end
        // a pair in the freeze clock is judged
        in_valid = 1'b1;
        in_pair  = '{value: $urandom_range(0, span), tag: 16'($urandom_range(0, 7))};
        take(in_pair);
        request_freeze();
        in_valid = 1'b0;
        for (int index = 0; index < late; index++) offer('{value: 0, tag: 16'(index)});
        check_report("random", late != 0);
      end
      // a clear meets a pair and a freeze
      request_clear();
      offer('{value: 7, tag: 1});
      in_valid = 1'b1;
      in_pair  = '{value: 3, tag: 1};
      freeze   = 1'b1;
      clear    = 1'b1;
      @(negedge clk);
      in_valid = 1'b0;
      freeze   = 1'b0;
      clear    = 1'b0;
      taken.delete();
      if (frozen || fill != 0) begin
        errors++;
        $error("unit %0d: clear with a pair and a freeze left %0d entries, frozen %b", unit, fill,
               frozen);
      end
    endtask

    initial begin
      int pairs;
      int runs;
      int span;
      int worst;
      in_valid     = 1'b0;
      in_pair      = '0;
      freeze       = 1'b0;
      clear        = 1'b0;
      busy_count   = 0;
      missed_count = 0;
      missed_sent  = 0;
      if (!$value$plusargs("pairs=%d", pairs)) pairs = 200;
      if (!$value$plusargs("runs=%d", runs)) runs = 50;
      if (!$value$plusargs("span=%d", span)) span = 300;
      if (!$value$plusargs("worst=%d", worst)) worst = 10000;
      wait (rst_n);
      @(negedge clk);
      if (K == 4) run_example();
      run_stream("best-case", worst, 1'b0);
      run_stream("worst-case", worst, 1'b1);
      run_random(runs, pairs, span);
      done_units++;
    end
  end

  initial begin
    errors     = 0;
    done_units = 0;
    wait (done_units == NumUnits);
    repeat (4) @(posedge clk);
    if (errors != 0) $fatal(1, "tb_topk: %0d errors", errors);
    $display("tb_topk: PASS");
    $finish;
  end

endmodule
