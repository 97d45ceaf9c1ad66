module pd_merge_node #(
  parameter  type         entry_t     = logic,
  parameter  int unsigned KeyWidth    = 18,
  parameter  int unsigned RelBits     = 10,
  parameter  int unsigned Width       = 10,
  parameter  int unsigned WidthA      = 10,
  parameter  int unsigned WidthB      = 10,
  parameter  bit          Root        = 1'b0,
  localparam int unsigned CountWidth  = $clog2(Width + 1),
  localparam int unsigned CountWidthA = $clog2(WidthA + 1),
  localparam int unsigned CountWidthB = $clog2(WidthB + 1)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     step_i,
  input  logic                     jump_i,
  input  entry_t [     WidthA-1:0] a_entries_i,
  input  logic   [CountWidthA-1:0] a_count_i,
  input  logic   [   KeyWidth-1:0] a_bound_i,
  output logic                     a_ready_o,
  input  entry_t [     WidthB-1:0] b_entries_i,
  input  logic   [CountWidthB-1:0] b_count_i,
  input  logic   [   KeyWidth-1:0] b_bound_i,
  output logic                     b_ready_o,
  output entry_t [      Width-1:0] out_entries_o,
  output logic   [ CountWidth-1:0] out_count_o,
  output logic   [   KeyWidth-1:0] out_bound_o,
  input  logic                     out_ready_i
);

  localparam int unsigned RelWidth = RelBits + 2;
  localparam int unsigned TagWidth = KeyWidth - RelWidth;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [RelWidth-1:0] rel_t;

  function automatic key_t rebase(key_t key);
    rel_t rel;
    rel = key[KeyWidth-1-:RelWidth];
    if (rel[RelWidth-1]) begin
      return {rel_t'(1) << RelBits, TagWidth'(0)};
    end else if (rel[RelBits]) begin
      return {2'b00, rel[RelBits-1:0], key[TagWidth-1:0]};
    end
    return '0;
  endfunction

  // output register
  entry_t [     Width-1:0] held;
  logic   [     Width-1:0] out_valid_q;
  entry_t [     Width-1:0] out_q;

  // input buffers
  entry_t [     Width-1:0] window_a;
  entry_t [     Width-1:0] window_b;
  logic   [CountWidth-1:0] pop_a;
  logic   [CountWidth-1:0] pop_b;

  pd_merge_buffer #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .WidthIn (WidthA),
    .Window  (Width)
  ) u_buffer_a (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .step_i      (step_i),
    .in_entries_i(a_entries_i),
    .in_count_i  (a_count_i),
    .ready_o     (a_ready_o),
    .window_o    (window_a),
    .pop_i       (pop_a)
  );

  pd_merge_buffer #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .WidthIn (WidthB),
    .Window  (Width)
  ) u_buffer_b (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .step_i      (step_i),
    .in_entries_i(b_entries_i),
    .in_count_i  (b_count_i),
    .ready_o     (b_ready_o),
    .window_o    (window_b),
    .pop_i       (pop_b)
  );

  // records that may leave: not above the other input's bound
  key_t [Width-1:0] key_a;
  key_t [Width-1:0] key_b;
  logic [Width-1:0] free_a;
  logic [Width-1:0] free_b;

  always_comb begin
    for (int index = 0; index < Width; index++) begin
      key_a[index]  = window_a[index].key;
      key_b[index]  = window_b[index].key;
      free_a[index] = window_a[index].rec.valid && key_a[index] <= b_bound_i;
      free_b[index] = window_b[index].rec.valid && key_b[index] <= a_bound_i;
    end
  end

  // One compare per pair on or above the anti-diagonal. Row p of before_a
  // marks the records of A among the first p of the merge, ties to A.
  logic [Width-1:0][Width-1:0] a_first;
  logic [  Width:0][Width-1:0] before_a;
  logic [Width-1:0]            before_b;

  always_comb begin
    a_first  = '0;
    before_a = '0;
    before_b = '0;
    for (int index_a = 0; index_a < Width; index_a++) begin
      for (int index_b = 0; index_b < Width - index_a; index_b++) begin
        a_first[index_a][index_b] = key_a[index_a] <= key_b[index_b];
      end
    end
    for (int row = 1; row <= Width; row++) begin
      for (int index_a = 0; index_a < row; index_a++) begin
        before_a[row][index_a] = free_a[index_a]
            && (!free_b[row-1-index_a] || a_first[index_a][row-1-index_a]);
      end
    end
    for (int index_b = 0; index_b < Width; index_b++) begin
      before_b[index_b] = free_b[index_b]
          && (!free_a[Width-1-index_b] || !a_first[Width-1-index_b][index_b]);
    end
  end

  // how many leave from each side
  logic                  enable;
  logic [CountWidth-1:0] count_a;
  logic [CountWidth-1:0] count_b;
  logic [CountWidth-1:0] count_out;

  if (Root) begin : g_root_enable
    assign enable = out_count_o == '0 || out_ready_i;
  end else begin : g_enable
    assign enable = out_ready_i;
  end

  always_comb begin
    count_a = '0;
    count_b = '0;
    for (int index = 0; index < Width; index++) begin
      count_a = count_a + CountWidth'(before_a[Width][index]);
      count_b = count_b + CountWidth'(before_b[index]);
    end
  end

  assign pop_a     = enable ? count_a : '0;
  assign pop_b     = enable ? count_b : '0;
  assign count_out = count_a + count_b;

  // Merged order: slot p takes A's next record when row p+1 holds one more
  // A record than row p, else B's. Windows are padded to a power of two so
  // that no index runs past them.
  localparam int unsigned IndexWidth = $clog2(Width);
  localparam int unsigned Padded = 1 << IndexWidth;

  entry_t [Padded-1:0] padded_a;
  entry_t [Padded-1:0] padded_b;
  entry_t [ Width-1:0] batch;
  logic   [ Width-1:0] batch_from_a;

  always_comb begin
    padded_a            = '0;
    padded_b            = '0;
    padded_a[Width-1:0] = window_a;
    padded_b[Width-1:0] = window_b;
    for (int slot = 0; slot < Width; slot++) begin
      logic [IndexWidth-1:0] taken_a;
      logic [    Padded-1:0] next_row;
      taken_a = '0;
      for (int index_a = 0; index_a < slot; index_a++) begin
        taken_a = taken_a + IndexWidth'(before_a[slot][index_a]);
      end
      next_row = '0;
      next_row[Width-1:0] = before_a[slot+1];
      batch_from_a[slot] = next_row[taken_a];
      batch[slot] = batch_from_a[slot] ? padded_a[taken_a] : padded_b[IndexWidth'(slot)-taken_a];
      batch[slot].rec.valid = CountWidth'(slot) < count_out;
      if (step_i) begin
        batch[slot].key = rebase(batch[slot].key);
      end
    end
  end

  // Lower bound of what the parent has not received yet: the lower of the
  // two heads before this clock's pops, raised to the last record already
  // sent, so that it never falls below a record in the parent's buffer.
  key_t first_a;
  key_t first_b;
  key_t lower_first;
  key_t last_out_q;
  key_t last_out;
  key_t bound_next;

  assign first_a     = window_a[0].rec.valid ? key_a[0] : a_bound_i;
  assign first_b     = window_b[0].rec.valid ? key_b[0] : b_bound_i;
  assign lower_first = (first_a <= first_b) ? first_a : first_b;

  always_comb begin
    last_out = last_out_q;
    for (int slot = 0; slot < Width; slot++) begin
      if (out_valid_q[slot]) begin
        last_out = out_q[slot].key;
      end
    end
    bound_next = (lower_first > last_out) ? lower_first : last_out;
  end

  always_comb begin
    held = out_q;
    for (int slot = 0; slot < Width; slot++) begin
      if (step_i) begin
        held[slot].key = rebase(held[slot].key);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      out_count_o <= '0;
      out_bound_o <= '0;
      last_out_q  <= '0;
    end else begin
      if (jump_i) begin
        out_bound_o <= '0;
        last_out_q  <= '0;
      end else begin
        out_bound_o <= step_i ? rebase(bound_next) : bound_next;
        last_out_q  <= step_i ? rebase(last_out) : last_out;
      end
      if (enable) begin
        out_count_o <= count_out;
        for (int slot = 0; slot < Width; slot++) begin
          out_valid_q[slot] <= batch[slot].rec.valid;
        end
      end else if (!Root) begin
        out_count_o <= '0;
        out_valid_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_q <= enable ? batch : held;
  end

  always_comb begin
    out_entries_o = out_q;
    for (int slot = 0; slot < Width; slot++) begin
      out_entries_o[slot].rec.valid = out_valid_q[slot];
    end
  end

`ifndef SYNTHESIS
  ap_count_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_a) + 32'(count_b) <= Width);

  for (genvar index = 0; index < Width; index++) begin : g_window_checks
    ap_a_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_a[index].rec.valid |-> key_a[index] <= a_bound_i);

    ap_b_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_b[index].rec.valid |-> key_b[index] <= b_bound_i);
  end

  ap_jump_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jump_i |-> !window_a[0].rec.valid && !window_b[0].rec.valid && out_count_o == '0 || Root);

  ap_out_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_count_o == '0 |-> out_valid_q == '0);

  for (genvar slot = 0; slot < Width; slot++) begin : g_slot_checks
    ap_batch_below_other_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      batch[slot].rec.valid && !step_i
      |-> batch[slot].key <= (batch_from_a[slot] ? b_bound_i : a_bound_i));

    ap_out_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q[slot] == (CountWidth'(slot) < out_count_o));

    if (slot > 0) begin : g_order
      ap_batch_ordered :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        batch[slot].rec.valid && !step_i |-> batch[slot].key >= batch[slot-1].key);
    end
  end

  if (Root) begin : g_root_checks
    ap_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_count_o != '0 && !out_ready_i |=> out_valid_q == $past(
        out_valid_q
    ));
  end
`endif

endmodule
