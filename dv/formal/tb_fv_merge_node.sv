module tb_fv_merge_node;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Width = 2;
  localparam int unsigned WidthIn = 2;
  localparam int unsigned RelBits = 20;
  localparam int unsigned KeyWidth = RelBits + 4;
  localparam int unsigned CountIn = $clog2(WidthIn + 1);

  typedef logic [KeyWidth-1:0] key_t;

  // one child: batches after a ready clock, keys rising from the bound
  class child_c;
    int unsigned  count;
    key_t         keys    [WidthIn];
    key_t         bound;
    key_t         last;
    int           send_bias;

    function void restart();
      count = 0;
      bound = '0;
      last  = '0;
      foreach (keys[slot]) keys[slot] = '0;
    endfunction

    // A registered child's bound covers the batch of its own clock, where
    // a leaf's bound lies below the batch it offers.
    function void step(bit ready_before, bit registered);
      key_t key;
      if (!registered) begin
        if (last > bound) begin
          bound = last;
        end
        bound = bound + key_t'($urandom_range(1));
      end
      count = 0;
      key   = bound;
      if (ready_before && $urandom_range(99) < send_bias) begin
        count = $urandom_range(1, WidthIn);
        for (int slot = 0; slot < WidthIn; slot++) begin
          key = key + key_t'($urandom_range(2));
          keys[slot] = key;
          if (slot < count) begin
            last = key;
          end
        end
      end
      if (registered) begin
        if (last > bound) begin
          bound = last;
        end
        bound = bound + key_t'($urandom_range(1));
      end
    endfunction
  endclass

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int unsigned sent[2];

  for (genvar variant = 0; variant < 2; variant++) begin : g_variant
    logic                              out_ready;
    logic [ CountIn-1:0]               a_count;
    logic [ WidthIn-1:0][KeyWidth-1:0] a_keys;
    key_t                              a_bound;
    logic [ CountIn-1:0]               b_count;
    logic [ WidthIn-1:0][KeyWidth-1:0] b_keys;
    key_t                              b_bound;
    logic                              a_ready_seen;
    logic                              b_ready_seen;
    child_c                            child_a;
    child_c                            child_b;

    fv_merge_node #(
      .Width  (Width),
      .WidthIn(WidthIn),
      .Direct (variant == 1),
      .RelBits(RelBits)
    ) u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .a_count_i  (a_count),
      .a_keys_i   (a_keys),
      .a_bound_i  (a_bound),
      .b_count_i  (b_count),
      .b_keys_i   (b_keys),
      .b_bound_i  (b_bound),
      .out_ready_i(out_ready)
    );

    always @(posedge clk) begin
      a_ready_seen <= rst_n && u_harness.a_ready;
      b_ready_seen <= rst_n && u_harness.b_ready;
      if (rst_n) begin
        sent[variant] += int'(u_harness.out_count);
      end
    end

    task automatic drive(bit in_reset, int unsigned ready_bias);
      if (child_a == null) begin
        child_a = new();
        child_b = new();
      end
      if (in_reset) begin
        child_a.restart();
        child_b.restart();
      end else begin
        child_a.step(variant == 1 ? u_harness.a_ready : a_ready_seen, variant == 0);
        child_b.step(variant == 1 ? u_harness.b_ready : b_ready_seen, variant == 0);
      end
      a_count = CountIn'(child_a.count);
      b_count = CountIn'(child_b.count);
      for (int slot = 0; slot < WidthIn; slot++) begin
        a_keys[slot] = child_a.keys[slot];
        b_keys[slot] = child_b.keys[slot];
      end
      a_bound   = child_a.bound;
      b_bound   = child_b.bound;
      out_ready = $urandom_range(99) < ready_bias;
    endtask
  end

  initial begin
    int unsigned ready_bias;
    rst_n = 1'b0;
    g_variant[0].drive(1'b1, 0);
    g_variant[1].drive(1'b1, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 256 == 0) begin
        ready_bias = $urandom_range(2) == 0 ? 100 : $urandom_range(30, 90);
        g_variant[0].child_a.send_bias = $urandom_range(20, 100);
        g_variant[0].child_b.send_bias = $urandom_range(20, 100);
        g_variant[1].child_a.send_bias = $urandom_range(20, 100);
        g_variant[1].child_b.send_bias = $urandom_range(20, 100);
      end
      // one reset in mid-run, which empties the children too
      rst_n = cycle != Cycles / 2;
      g_variant[0].drive(!rst_n, ready_bias);
      g_variant[1].drive(!rst_n, ready_bias);
      @(negedge clk);
    end
    if (sent[0] < Cycles / 2 || sent[1] < Cycles / 2) begin
      $error("stimulus too weak: %0d and %0d records sent", sent[0], sent[1]);
    end
    $display("tb_fv_merge_node: %0d clocks, %0d records through the node with registered children, %0d with direct ones",
             Cycles, sent[0], sent[1]);
    $finish;
  end

endmodule
