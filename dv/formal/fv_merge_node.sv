module fv_merge_node #(
  parameter  int unsigned Width      = 2,
  parameter  int unsigned WidthIn    = 2,
  // children that write in the clock they offer, as leaves do
  parameter  bit          Direct     = 1'b0,
  parameter  int unsigned RelBits    = 2,
  localparam int unsigned KeyWidth   = RelBits + 4,
  localparam int unsigned CountIn    = $clog2(WidthIn + 1),
  localparam int unsigned CountOut   = $clog2(Width + 1)
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic [ CountIn-1:0]                 a_count_i,
  input logic [ WidthIn-1:0][KeyWidth-1:0]   a_keys_i,
  input logic [KeyWidth-1:0]                 a_bound_i,
  input logic [ CountIn-1:0]                 b_count_i,
  input logic [ WidthIn-1:0][KeyWidth-1:0]   b_keys_i,
  input logic [KeyWidth-1:0]                 b_bound_i,
  input logic                                out_ready_i
);

  localparam int unsigned SeqWidth = 5;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [SeqWidth-1:0] seq_t;

  // A record names its side and its place in that side's stream, so the
  // output shows one lost, repeated or overtaken.
  typedef struct packed {
    logic       valid;
    logic [5:0] len;
    logic       from_b;
    seq_t       seq;
  } rec_t;

  typedef struct packed {
    key_t key;
    rec_t rec;
  } entry_t;

  // batches of the two children, numbered on from what each has sent
  seq_t                     a_sent_q;
  seq_t                     b_sent_q;
  entry_t [WidthIn-1:0]     a_entries;
  entry_t [WidthIn-1:0]     b_entries;
  logic                     a_ready;
  logic                     b_ready;
  entry_t [  Width-1:0]     out_entries;
  logic   [CountOut-1:0]    out_count;
  key_t                     out_bound;

  always_comb begin
    for (int slot = 0; slot < WidthIn; slot++) begin
      a_entries[slot]            = '0;
      a_entries[slot].key        = a_keys_i[slot];
      a_entries[slot].rec.valid  = slot < int'(a_count_i);
      a_entries[slot].rec.len    = 6'(slot + 1);
      a_entries[slot].rec.seq    = a_sent_q + seq_t'(slot);
      b_entries[slot]            = '0;
      b_entries[slot].key        = b_keys_i[slot];
      b_entries[slot].rec.valid  = slot < int'(b_count_i);
      b_entries[slot].rec.len    = 6'(slot + 1);
      b_entries[slot].rec.from_b = 1'b1;
      b_entries[slot].rec.seq    = b_sent_q + seq_t'(slot);
    end
  end

  pd_merge_node #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .Inputs  (2),
    .WidthIn (WidthIn),
    .Direct  ({2{Direct}}),
    .Window  (Width),
    .Width   (Width)
  ) u_node (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .step_i       (1'b0),
    .jump_i       (1'b0),
    .in_entries_i ({b_entries, a_entries}),
    .in_count_i   ({b_count_i, a_count_i}),
    .in_bound_i   ({b_bound_i, a_bound_i}),
    .in_ahead_i   ({b_bound_i, a_bound_i}),
    .in_ready_o   ({b_ready, a_ready}),
    .out_entries_o(out_entries),
    .out_count_o  (out_count),
    .out_bound_o  (out_bound),
    .out_ready_i  (out_ready_i)
  );

  // history: each child's bound and last key sent, the ready of the clock
  // before, and what the node has sent
  key_t a_bound_q;
  key_t b_bound_q;
  key_t a_last_q;
  key_t b_last_q;
  logic a_ready_q;
  logic b_ready_q;
  seq_t a_out_q;
  seq_t b_out_q;
  key_t out_bound_q;
  logic out_seen_q;
  key_t out_last_q;
  key_t a_top;
  key_t b_top;

  // last key sent so far, this clock's batch included
  always_comb begin
    a_top = a_last_q;
    b_top = b_last_q;
    for (int slot = 0; slot < WidthIn; slot++) begin
      if (slot < int'(a_count_i)) begin
        a_top = a_keys_i[slot];
      end
      if (slot < int'(b_count_i)) begin
        b_top = b_keys_i[slot];
      end
    end
  end

  // checks of the node's output in this clock
  logic out_ordered;
  logic out_numbered;
  logic out_not_ahead;
  logic out_bounded;
  seq_t a_expect;
  seq_t b_expect;
  key_t previous;
  logic previous_seen;
  key_t a_limit;
  key_t b_limit;

  // A record sent now was chosen against the bounds of the clock before. A
  // side's records sent from then on lie at or above that bound.
  assign a_limit = a_bound_q;
  assign b_limit = b_bound_q;

  always_comb begin
    out_ordered   = 1'b1;
    out_numbered  = 1'b1;
    out_not_ahead = 1'b1;
    out_bounded   = out_bound >= out_bound_q;
    a_expect      = a_out_q;
    b_expect      = b_out_q;
    previous      = out_last_q;
    previous_seen = out_seen_q;
    for (int slot = 0; slot < Width; slot++) begin
      if (slot < int'(out_count)) begin
        if (previous_seen && out_entries[slot].key < previous) begin
          out_ordered = 1'b0;
        end
        if (!out_entries[slot].rec.valid) begin
          out_numbered = 1'b0;
        end
        if (out_entries[slot].rec.from_b) begin
          if (out_entries[slot].rec.seq != b_expect) begin
            out_numbered = 1'b0;
          end
          if (out_entries[slot].key > a_limit) begin
            out_not_ahead = 1'b0;
          end
          b_expect++;
        end else begin
          if (out_entries[slot].rec.seq != a_expect) begin
            out_numbered = 1'b0;
          end
          if (out_entries[slot].key > b_limit) begin
            out_not_ahead = 1'b0;
          end
          a_expect++;
        end
        // the node's bound passes what it sends and stays below the rest
        if (out_entries[slot].key > out_bound || out_entries[slot].key < out_bound_q) begin
          out_bounded = 1'b0;
        end
        previous      = out_entries[slot].key;
        previous_seen = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_sent_q   <= '0;
      b_sent_q   <= '0;
      a_bound_q  <= '0;
      b_bound_q  <= '0;
      a_last_q   <= '0;
      b_last_q   <= '0;
      a_ready_q  <= 1'b0;
      b_ready_q  <= 1'b0;
      a_out_q    <= '0;
      b_out_q    <= '0;
      out_bound_q <= '0;
      out_seen_q <= 1'b0;
      out_last_q <= '0;
    end else begin
      a_sent_q   <= a_sent_q + seq_t'(a_count_i);
      b_sent_q   <= b_sent_q + seq_t'(b_count_i);
      a_bound_q  <= a_bound_i;
      b_bound_q  <= b_bound_i;
      a_last_q   <= a_top;
      b_last_q   <= b_top;
      a_ready_q  <= a_ready;
      b_ready_q  <= b_ready;
      a_out_q    <= a_expect;
      b_out_q    <= b_expect;
      out_bound_q <= out_bound;
      out_seen_q <= previous_seen;
      out_last_q <= previous;
    end
  end

  // Children: a batch only after a ready clock, keys rising within and
  // across batches, and a bound that never falls. A child that writes
  // directly, as a leaf does, sends its batch at or above the bound of its
  // clock, and that bound covers every key sent in the clocks before. A
  // registered child's bound already covers the batch of its clock, which
  // its parent sees at once, and the batch lies at or above the bound of
  // the clock before.
  logic a_batch_ok;
  logic b_batch_ok;

  always_comb begin
    a_batch_ok = a_count_i == '0 || ((Direct ? a_ready : a_ready_q) && 32'(a_count_i) <= WidthIn);
    b_batch_ok = b_count_i == '0 || ((Direct ? b_ready : b_ready_q) && 32'(b_count_i) <= WidthIn);
    for (int slot = 0; slot < WidthIn; slot++) begin
      if (slot < int'(a_count_i)) begin
        a_batch_ok &= a_keys_i[slot] >= a_last_q;
        a_batch_ok &= Direct ? a_keys_i[slot] >= a_bound_i
                             : a_keys_i[slot] >= a_bound_q && a_keys_i[slot] <= a_bound_i;
        if (slot > 0) begin
          a_batch_ok &= a_keys_i[slot] >= a_keys_i[slot-1];
        end
      end
      if (slot < int'(b_count_i)) begin
        b_batch_ok &= b_keys_i[slot] >= b_last_q;
        b_batch_ok &= Direct ? b_keys_i[slot] >= b_bound_i
                             : b_keys_i[slot] >= b_bound_q && b_keys_i[slot] <= b_bound_i;
        if (slot > 0) begin
          b_batch_ok &= b_keys_i[slot] >= b_keys_i[slot-1];
        end
      end
    end
    a_batch_ok &= a_bound_i >= a_last_q && a_bound_i >= a_bound_q;
    b_batch_ok &= b_bound_i >= b_last_q && b_bound_i >= b_bound_q;
  end

  // events that the bounded proof is meant to reach: a batch that takes
  // from both sides, and three records of each side through the node
  logic mixed_batch;
  logic both_through;

  assign mixed_batch  = 32'(out_count) == Width
      && out_entries[0].rec.from_b != out_entries[Width-1].rec.from_b;
  assign both_through = a_out_q >= seq_t'(3) && b_out_q >= seq_t'(3);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (a_batch_ok);
      assume (b_batch_ok);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (out_ordered);
      assert (out_numbered);
      assert (out_not_ahead);
      assert (out_bounded);
      cover (mixed_batch);
      cover (both_through);
    end
  end
`else
  asm_a_batch :
  assume property (@(posedge clk_i) disable iff (!rst_ni) a_batch_ok);

  asm_b_batch :
  assume property (@(posedge clk_i) disable iff (!rst_ni) b_batch_ok);

  ap_out_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ordered);

  ap_out_numbered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_numbered);

  ap_out_not_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_not_ahead);

  ap_out_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_bounded);

  cp_mixed_batch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mixed_batch);

  cp_both_through :
  cover property (@(posedge clk_i) disable iff (!rst_ni) both_through);
`endif

endmodule
