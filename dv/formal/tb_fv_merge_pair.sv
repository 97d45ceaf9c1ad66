module tb_fv_merge_pair;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned TimeBits = 32;

  typedef logic [TimeBits-1:0] time_t;

  // one source: a record held until taken, and a bound below its next record
  class source_c;
    bit          valid;
    time_t       time_now;
    logic  [2:0] cls;
    logic  [2:0] subch;
    time_t       bound;
    int          show_bias;

    function void restart();
      valid    = 1'b0;
      time_now = time_t'($urandom_range(3));
      cls      = '0;
      subch    = '0;
      bound    = time_now;
    endfunction

    // after the clock edge: a taken record leaves, and the next may appear
    function void step(bit taken);
      if (valid && taken) begin
        valid = 1'b0;
        if ($urandom_range(3) == 0) begin
          bound = time_now + 1;
        end else begin
          time_now = time_now + time_t'($urandom_range(1, 3));
          bound    = time_now;
        end
      end
      if (!valid && $urandom_range(99) < show_bias) begin
        logic [5:0] tag;
        tag = 6'($urandom);
        if (bound > time_now) begin
          time_now = bound;
          {cls, subch} = tag;
        end else if (tag >= {cls, subch}) begin
          {cls, subch} = tag;
        end
        valid = 1'b1;
      end else if (!valid && bound < time_now) begin
        bound = bound + time_t'($urandom_range(1));
      end
    endfunction
  endclass

  logic          clk;
  logic          rst_n;
  logic          out_take;
  logic          a_valid;
  time_t         a_time;
  logic    [2:0] a_cls;
  logic    [2:0] a_subch;
  time_t         a_bound;
  logic          b_valid;
  time_t         b_time;
  logic    [2:0] b_cls;
  logic    [2:0] b_subch;
  time_t         b_bound;
  source_c       source_a;
  source_c       source_b;
  int            reader_bias;
  int            taken;
  int            a_progress;

  fv_merge_pair #(
    .TimeBits(TimeBits)
  ) u_harness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .a_valid_i     (a_valid),
    .a_time_i      (a_time),
    .a_cls_i       (a_cls),
    .a_subch_i     (a_subch),
    .a_bound_time_i(a_bound),
    .b_valid_i     (b_valid),
    .b_time_i      (b_time),
    .b_cls_i       (b_cls),
    .b_subch_i     (b_subch),
    .b_bound_time_i(b_bound),
    .out_take_i    (out_take)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  logic a_take_seen;
  logic b_take_seen;

  always @(posedge clk) begin
    a_take_seen <= u_harness.a_take;
    b_take_seen <= u_harness.b_take;
    if (rst_n && out_take) begin
      taken++;
    end
    if (rst_n && u_harness.eager_q && u_harness.eager && u_harness.a_take && u_harness.b_valid_i) begin
      a_progress++;
    end
  end

  initial begin
    source_a = new();
    source_b = new();
    source_a.restart();
    source_b.restart();
    rst_n      = 1'b0;
    out_take   = 1'b0;
    taken      = 0;
    a_progress = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 256 == 0) begin
        source_a.show_bias = $urandom_range(20, 100);
        source_b.show_bias = $urandom_range(20, 100);
        reader_bias        = $urandom_range(2) == 0 ? 100 : $urandom_range(20, 90);
      end
      // one reset in mid-run, which empties the sources too
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        source_a.restart();
        source_b.restart();
      end else begin
        rst_n = 1'b1;
        source_a.step(a_take_seen);
        source_b.step(b_take_seen);
      end
      {a_valid, a_time, a_cls, a_subch, a_bound} = {
        source_a.valid, source_a.time_now, source_a.cls, source_a.subch, source_a.bound
      };
      {b_valid, b_time, b_cls, b_subch, b_bound} = {
        source_b.valid, source_b.time_now, source_b.cls, source_b.subch, source_b.bound
      };
      #0;
      out_take = u_harness.out_rec.valid && $urandom_range(99) < reader_bias;
      @(negedge clk);
    end
    if (taken < Cycles / 4 || a_progress == 0) begin
      $error("stimulus too weak: %0d records taken, %0d contested takes", taken, a_progress);
    end
    $display("tb_fv_merge_pair: %0d clocks, %0d records taken, %0d contested takes", Cycles, taken,
             a_progress);
    $finish;
  end

endmodule
