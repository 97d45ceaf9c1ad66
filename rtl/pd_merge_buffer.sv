module pd_merge_buffer #(
  parameter  type         entry_t      = logic,
  parameter  int unsigned KeyWidth     = 18,
  parameter  int unsigned RelBits      = 10,
  parameter  int unsigned WidthIn      = 6,
  parameter  int unsigned Window       = 10,
  localparam int unsigned InCountWidth = $clog2(WidthIn + 1),
  localparam int unsigned PopWidth     = $clog2(Window + 1)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      step_i,
  input  entry_t [     WidthIn-1:0] in_entries_i,
  input  logic   [InCountWidth-1:0] in_count_i,
  output logic                      ready_o,
  output entry_t [      Window-1:0] window_o,
  input  logic   [    PopWidth-1:0] pop_i
);

  // Ready is sampled a clock before the batch lands and ignores this clock's
  // pops. One batch beyond that keeps a full window after the writer was
  // held, so a backlog leaves without a bubble.
  localparam int unsigned Depth = Window + 3 * WidthIn;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned RelWidth = RelBits + 2;
  localparam int unsigned TagWidth = KeyWidth - RelWidth;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [RelWidth-1:0] rel_t;
  typedef logic [CountWidth-1:0] count_t;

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

  entry_t [Depth-1:0] entries_q;
  count_t             count_q;

  always_comb begin
    for (int index = 0; index < Window; index++) begin
      window_o[index]           = entries_q[index];
      window_o[index].rec.valid = count_t'(index) < count_q;
    end
  end

  // Append behind the held entries, then drop the popped ones. The sources
  // are padded to a power of two so that no index runs past them.
  localparam int unsigned InBits = (WidthIn > 1) ? $clog2(WidthIn) : 1;
  localparam int unsigned ShiftBits = $clog2(Depth + Window + 1);

  entry_t [   (1 << InBits)-1:0] in_padded;
  entry_t [           Depth-1:0] joined;
  entry_t [(1 << ShiftBits)-1:0] joined_padded;
  entry_t [           Depth-1:0] shifted;

  always_comb begin
    in_padded              = '0;
    in_padded[WidthIn-1:0] = in_entries_i;
    for (int index = 0; index < Depth; index++) begin
      logic [CountWidth:0] offset;
      offset = (CountWidth + 1)'(index) - (CountWidth + 1)'(count_q);
      if (offset[CountWidth] || 32'(offset) >= WidthIn) begin
        joined[index] = entries_q[index];
      end else begin
        joined[index] = in_padded[offset[InBits-1:0]];
      end
    end
  end

  always_comb begin
    for (int index = 0; index < (1 << ShiftBits); index++) begin
      joined_padded[index] = (index < Depth) ? joined[index] : '0;
    end
    for (int index = 0; index < Depth; index++) begin
      shifted[index] = joined_padded[ShiftBits'(index)+ShiftBits'(pop_i)];
      if (step_i) begin
        shifted[index].key = rebase(shifted[index].key);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    entries_q <= shifted;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + count_t'(in_count_i) - count_t'(pop_i);
    end
  end

  assign ready_o = 32'(count_q) + 32'(in_count_i) + WidthIn <= Depth;

`ifndef SYNTHESIS
  ap_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) <= Depth);

  ap_append_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) + 32'(in_count_i) <= Depth);

  ap_pop_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_t'(pop_i) <= count_q);

  ap_rebase_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_i && count_q != '0 |-> entries_q[0].key[KeyWidth-1-:2] == 2'b01);

  for (genvar slot = 0; slot < WidthIn; slot++) begin : g_in_checks
    ap_in_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_entries_i[slot].rec.valid == (InCountWidth'(slot) < in_count_i));
  end

  for (genvar index = 1; index < Window; index++) begin : g_order
    ap_window_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_o[index].rec.valid |-> window_o[index].key >= window_o[index-1].key);
  end
`endif

endmodule
