module pd_merge_buffer #(
  parameter  type         entry_t      = logic,
  parameter  int unsigned KeyWidth     = 18,
  parameter  int unsigned RelBits      = 10,
  parameter  int unsigned WidthIn      = 6,
  parameter  int unsigned Window       = 10,
  parameter  int unsigned Reads        = 10,
  // the writer's batch lands in the clock it is offered (a leaf)
  parameter  bit          Direct       = 1'b0,
  localparam int unsigned InCountWidth = $clog2(WidthIn + 1),
  localparam int unsigned OffsetWidth  = (Window > 1) ? $clog2(Window) : 1,
  // Ready is sampled a clock before the batch lands and ignores this clock's
  // pops, and records that left keep their place for a clock until they are
  // read out. One batch beyond both keeps a full window after the writer was
  // held, so a backlog leaves without a bubble.
  localparam int unsigned Depth        = 2 * Window + 3 * WidthIn,
  localparam int unsigned PtrWidth     = $clog2(Depth),
  localparam int unsigned LenWidth     = 6
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      step_i,
  input  entry_t [     WidthIn-1:0]                 in_entries_i,
  input  logic   [InCountWidth-1:0]                 in_count_i,
  output logic                                      ready_o,
  output logic   [        Window:0]                 window_valid_o,
  output logic   [        Window:0][   KeyWidth-1:0] window_keys_o,
  output logic   [        Window:0][   LenWidth-1:0] window_lens_o,
  output logic   [    PtrWidth-1:0]                 read_ptr_o,
  input  logic   [      Window-1:0]                 pop_i,
  input  logic   [      Window-1:0]                 free_i,
  input  logic   [    PtrWidth-1:0]                 read_base_i,
  input  logic   [       Reads-1:0][OffsetWidth-1:0] read_offset_i,
  output entry_t [       Reads-1:0]                 read_data_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned InBits = (WidthIn > 1) ? $clog2(WidthIn) : 1;
  localparam int unsigned RelWidth = RelBits + 2;
  localparam int unsigned TagWidth = KeyWidth - RelWidth;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [RelWidth-1:0] rel_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  typedef struct packed {
    logic                valid;
    key_t                key;
    logic [LenWidth-1:0] len;
  } tag_t;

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

  function automatic ptr_t advance(ptr_t ptr, logic [CountWidth-1:0] distance);
    logic [CountWidth:0] sum;
    sum = (CountWidth + 1)'(ptr) + (CountWidth + 1)'(distance);
    return ptr_t'((32'(sum) >= Depth) ? 32'(sum) - Depth : 32'(sum));
  endfunction

  // Pops and frees arrive as thermometers. Their one-hot edges pick among
  // results prepared from registers, so no adder follows the selection.
  function automatic logic [Window:0] edge_of(logic [Window-1:0] thermometer);
    logic [Window:0] place;
    for (int index = 0; index <= Window; index++) begin
      place[index] = (index == 0 || thermometer[index-1]) && (index == Window || !thermometer[index]);
    end
    return place;
  endfunction

  function automatic count_t count_of(logic [Window-1:0] thermometer);
    count_t count;
    count = '0;
    for (int index = 0; index < Window; index++) begin
      count = count + count_t'(thermometer[index]);
    end
    return count;
  endfunction

  // Keys and lengths move through the buffer with their valid bits and the
  // records stay in a ring where they were written, so that the pops of the
  // merge reach only the keys. Records that left stay held until the node
  // releases them.
  logic   [    Depth-1:0]                 valid_q;
  key_t   [    Depth-1:0]                 keys_q;
  logic   [    Depth-1:0][LenWidth-1:0]   lens_q;
  count_t                                 count_q;
  count_t                                 held_q;
  entry_t [    Depth-1:0]                 store_q;
  ptr_t                                   read_ptr_q;
  ptr_t                                   write_ptr;
  logic   [     Window:0]                 pop_place;

  assign write_ptr  = advance(read_ptr_q, count_q);
  assign read_ptr_o = read_ptr_q;
  assign pop_place  = edge_of(pop_i);

  // reads of records that left, padded to a power of two so that no index
  // runs past the ring
  entry_t [(1 << PtrWidth)-1:0] store_view;

  always_comb begin
    for (int index = 0; index < (1 << PtrWidth); index++) begin
      store_view[index] = (index < Depth) ? store_q[index] : '0;
    end
    for (int port = 0; port < Reads; port++) begin
      read_data_o[port] = store_view[advance(read_base_i, count_t'(read_offset_i[port]))];
    end
  end

  // Keys: append behind the held ones, then drop the popped ones. The first
  // free place is the edge of the valid bits, so the append reads no count.
  tag_t [WidthIn-1:0] in_tags;
  tag_t [  Depth-1:0] joined;
  tag_t [  Depth-1:0] shifted;
  logic [  Depth-1:0] append_at;

  always_comb begin
    for (int slot = 0; slot < WidthIn; slot++) begin
      in_tags[slot].valid = in_entries_i[slot].rec.valid;
      in_tags[slot].key   = in_entries_i[slot].key;
      in_tags[slot].len   = in_entries_i[slot].rec.len;
    end
    append_at[0] = !valid_q[0];
    for (int index = 1; index < Depth; index++) begin
      append_at[index] = valid_q[index-1] && !valid_q[index];
    end
  end

  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      if (valid_q[index]) begin
        joined[index] = '{valid: 1'b1, key: keys_q[index], len: lens_q[index]};
      end else begin
        joined[index] = '0;
        for (int slot = 0; slot < WidthIn && slot <= index; slot++) begin
          if (append_at[index-slot]) begin
            joined[index] = joined[index] | in_tags[slot];
          end
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      shifted[index] = '0;
      for (int distance = 0; distance <= Window; distance++) begin
        if (pop_place[distance] && index + distance < Depth) begin
          shifted[index] = shifted[index] | joined[index+distance];
        end
      end
      if (step_i) begin
        shifted[index].key = rebase(shifted[index].key);
      end
    end
  end

  // The node sees a registered writer's batch in the clock it arrives, as
  // if it had landed. A leaf's batch is formed from the source's ports in
  // this clock and is seen from the next. Each place of the window keeps
  // its own register of the incoming slot that would land there, so that
  // the window's multiplexers have no shared select.
  logic [Window:0][WidthIn-1:0] window_pick_q;
  logic [  Depth:0]             valid_next;
  logic [ Window:0]             append_next;

  always_comb begin
    valid_next[0] = 1'b1;
    for (int index = 0; index < Depth; index++) begin
      valid_next[index+1] = shifted[index].valid;
    end
    for (int index = 0; index <= Window; index++) begin
      append_next[index] = valid_next[index] && !valid_next[index+1];
    end
  end

  if (Direct) begin : g_direct_window
    always_comb begin
      for (int index = 0; index <= Window; index++) begin
        window_valid_o[index] = valid_q[index];
        window_keys_o[index]  = keys_q[index];
        window_lens_o[index]  = lens_q[index];
      end
    end

    logic unused_pick;
    assign unused_pick = ^window_pick_q;
  end else begin : g_bypass_window
    always_comb begin
      for (int index = 0; index <= Window; index++) begin
        tag_t tag;
        tag = '0;
        if (valid_q[index]) begin
          tag = '{valid: 1'b1, key: keys_q[index], len: lens_q[index]};
        end else begin
          for (int slot = 0; slot < WidthIn; slot++) begin
            if (window_pick_q[index][slot]) begin
              tag = tag | in_tags[slot];
            end
          end
        end
        window_valid_o[index] = tag.valid;
        window_keys_o[index]  = tag.key;
        window_lens_o[index]  = tag.len;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index <= Window; index++) begin
        for (int slot = 0; slot < WidthIn; slot++) begin
          window_pick_q[index][slot] <= index == slot;
        end
      end
    end else begin
      for (int index = 0; index <= Window; index++) begin
        window_pick_q[index] <= '0;
        for (int slot = 0; slot < WidthIn && slot <= index; slot++) begin
          window_pick_q[index][slot] <= append_next[index-slot];
        end
      end
    end
  end

  // records: the batch goes into the ring behind the live and held ones
  entry_t [(1 << InBits)-1:0] in_padded;

  always_comb begin
    in_padded              = '0;
    in_padded[WidthIn-1:0] = in_entries_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int index = 0; index < Depth; index++) begin
        valid_q[index] <= shifted[index].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Depth; index++) begin
      logic [PtrWidth:0] slot;
      keys_q[index] <= shifted[index].key;
      lens_q[index] <= shifted[index].len;
      slot = (PtrWidth + 1)'(index) - (PtrWidth + 1)'(write_ptr);
      if (slot[PtrWidth]) begin
        slot = slot + (PtrWidth + 1)'(Depth);
      end
      if (32'(slot) < 32'(in_count_i)) begin
        store_q[index] <= in_padded[slot[InBits-1:0]];
      end
    end
  end

  // pointer and counts of each possible pop
  ptr_t   read_ptr_next;
  count_t count_next;
  count_t held_next;
  count_t count_in;
  count_t held_kept;

  assign count_in  = count_q + count_t'(in_count_i);
  assign held_kept = held_q - count_of(free_i);

  always_comb begin
    read_ptr_next = '0;
    count_next    = '0;
    held_next     = '0;
    for (int distance = 0; distance <= Window; distance++) begin
      if (pop_place[distance]) begin
        read_ptr_next = read_ptr_next | advance(read_ptr_q, count_t'(distance));
        count_next    = count_next | (count_in - count_t'(distance));
      end
    end
    for (int distance = 0; distance <= Window; distance++) begin
      if (pop_place[distance]) begin
        held_next = held_next | (held_kept + count_t'(distance));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      held_q     <= '0;
      read_ptr_q <= '0;
    end else begin
      count_q    <= count_next;
      held_q     <= held_next;
      read_ptr_q <= read_ptr_next;
    end
  end

  // A direct writer's batch is the one that ready admits, so ready leaves
  // it out.
  if (Direct) begin : g_direct_ready
    assign ready_o = 32'(count_q) + 32'(held_q) + WidthIn <= Depth;
  end else begin : g_ready
    assign ready_o = 32'(count_q) + 32'(held_q) + 32'(in_count_i) + WidthIn <= Depth;
  end

`ifndef SYNTHESIS
  ap_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) + 32'(held_q) <= Depth);

  ap_append_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) + 32'(held_q) + 32'(in_count_i) <= Depth);

  ap_pop_thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(pop_place));

  ap_free_thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(edge_of(free_i)));

  ap_pop_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_of(pop_i) <= count_in && (pop_i == '0 || joined[count_of(pop_i)-1].valid));

  ap_free_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_of(free_i) <= held_q);

  ap_pointer_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(read_ptr_q) < Depth);

  ap_rebase_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_i && count_q != '0 |-> keys_q[0][KeyWidth-1-:2] == 2'b01);

  for (genvar index = 0; index < Depth; index++) begin : g_valid_checks
    ap_valid_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[index] == (count_t'(index) < count_q));
  end

  for (genvar index = 0; index <= Window; index++) begin : g_pick_checks
    for (genvar slot = 0; slot < WidthIn; slot++) begin : g_slot
      if (slot <= index) begin : g_reach
        ap_pick_matches :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          window_pick_q[index][slot] == append_at[index-slot]);
      end else begin : g_beyond
        ap_pick_empty :
        assert property (@(posedge clk_i) disable iff (!rst_ni) !window_pick_q[index][slot]);
      end
    end
  end

  for (genvar slot = 0; slot < WidthIn; slot++) begin : g_in_checks
    ap_in_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_entries_i[slot].rec.valid == (InCountWidth'(slot) < in_count_i));
  end

  for (genvar index = 1; index <= Window; index++) begin : g_order
    ap_window_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_valid_o[index] |-> window_keys_o[index] >= window_keys_o[index-1]);
  end
`endif

endmodule
