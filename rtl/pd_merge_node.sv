module pd_merge_node #(
  parameter  type                     entry_t    = logic,
  parameter  int unsigned             KeyWidth   = 18,
  parameter  int unsigned             RelBits    = 10,
  parameter  int unsigned             Inputs     = 2,
  // widest input batch, and each input's own width (zero for the widest)
  parameter  int unsigned             WidthIn    = 12,
  parameter  logic [Inputs-1:0][7:0]  InWidths   = '0,
  // inputs written by a leaf in the clock the leaf offers its batch
  parameter  logic [Inputs-1:0]       Direct     = '0,
  // inputs whose leaf gives its bound of the clock for this node's own bound
  parameter  logic [Inputs-1:0]       Ahead      = '0,
  // keys of each input that the selection reads
  parameter  int unsigned             Window     = 12,
  parameter  int unsigned             Width      = 12,
  parameter  bit                      Root       = 1'b0,
  localparam int unsigned             CountWidth = $clog2(Width + 1),
  localparam int unsigned             CountIn    = $clog2(WidthIn + 1)
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic                                        step_i,
  input  logic                                        jump_i,
  input  entry_t [    Inputs-1:0][ WidthIn-1:0]       in_entries_i,
  input  logic   [    Inputs-1:0][ CountIn-1:0]       in_count_i,
  input  logic   [    Inputs-1:0][KeyWidth-1:0]       in_bound_i,
  input  logic   [    Inputs-1:0][KeyWidth-1:0]       in_ahead_i,
  output logic   [    Inputs-1:0]                     in_ready_o,
  output entry_t [     Width-1:0]                     out_entries_o,
  output logic   [CountWidth-1:0]                     out_count_o,
  output logic   [  KeyWidth-1:0]                     out_bound_o,
  input  logic                                        out_ready_i
);

  localparam int unsigned RelWidth = RelBits + 2;
  localparam int unsigned TagWidth = KeyWidth - RelWidth;
  localparam int unsigned LenWidth = 6;
  localparam int unsigned OffsetWidth = (Window > 1) ? $clog2(Window) : 1;
  localparam int unsigned FromWidth = (Inputs > 1) ? $clog2(Inputs) : 1;
  localparam int unsigned PtrWidth = $clog2(2 * Window + 3 * WidthIn);
  localparam int unsigned RankWidth = $clog2(Inputs * Window + 1);
  localparam int unsigned Span = 1 << $clog2(KeyWidth);

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [RelWidth-1:0] rel_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [FromWidth-1:0] from_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [RankWidth-1:0] rank_t;

  function automatic int unsigned input_width(int unsigned index);
    return (InWidths[index] == '0) ? WidthIn : int'(InWidths[index]);
  endfunction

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

  // a below b, as a tree of bit groups rather than a ripple from the top
  function automatic logic below(key_t a, key_t b);
    logic [Span-1:0] less;
    logic [Span-1:0] same;
    less = '0;
    same = '1;
    for (int bit_index = 0; bit_index < KeyWidth; bit_index++) begin
      less[bit_index] = !a[bit_index] && b[bit_index];
      same[bit_index] = a[bit_index] == b[bit_index];
    end
    for (int span = 1; span < Span; span = 2 * span) begin
      for (int group = 0; group < Span; group += 2 * span) begin
        less[group] = less[group+span] || (same[group+span] && less[group]);
        same[group] = same[group+span] && same[group];
      end
    end
    return less[0];
  endfunction

  function automatic logic [Window:0] edge_of(logic [Window-1:0] thermometer);
    logic [Window:0] place;
    for (int index = 0; index <= Window; index++) begin
      place[index] = (index == 0 || thermometer[index-1]) && (index == Window || !thermometer[index]);
    end
    return place;
  endfunction

  function automatic logic [CountWidth-1:0] count_of(logic [Window-1:0] thermometer);
    logic [CountWidth-1:0] count;
    count = '0;
    for (int index = 0; index < Window; index++) begin
      count = count + CountWidth'(thermometer[index]);
    end
    return count;
  endfunction

  // selection stage: which records left in the last clock, and from where
  logic                                sel_load;
  logic                                sel_advance;
  logic                                enable;
  logic    [CountWidth-1:0]            sel_count_q;
  logic    [    Inputs-1:0][Window-1:0] sel_pop_q;
  logic    [     Width-1:0]            sel_valid_q;
  from_t   [     Width-1:0]            sel_from_q;
  offset_t [     Width-1:0]            sel_offset_q;
  key_t    [     Width-1:0]            sel_key_q;
  len_t    [     Width-1:0]            sel_len_q;
  ptr_t    [    Inputs-1:0]            sel_base_q;

  // input buffers and their windows
  logic    [    Inputs-1:0][  Window:0] window_valid;
  key_t    [    Inputs-1:0][  Window:0] window_key;
  len_t    [    Inputs-1:0][  Window:0] window_len;
  ptr_t    [    Inputs-1:0]            read_ptr;
  entry_t  [    Inputs-1:0][ Width-1:0] read;
  logic    [    Inputs-1:0][Window-1:0] chosen;
  logic    [    Inputs-1:0][Window-1:0] free;

  for (genvar index = 0; index < Inputs; index++) begin : g_input
    localparam int unsigned InWidth = input_width(index);
    localparam int unsigned InPtrWidth = $clog2(2 * Window + 3 * InWidth);

    logic [InPtrWidth-1:0] buffer_ptr;

    pd_merge_buffer #(
      .entry_t (entry_t),
      .KeyWidth(KeyWidth),
      .RelBits (RelBits),
      .WidthIn (InWidth),
      .Window  (Window),
      .Reads   (Width),
      .Direct  (Direct[index])
    ) u_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (step_i),
      .in_entries_i  (in_entries_i[index][InWidth-1:0]),
      .in_count_i    (in_count_i[index][$clog2(InWidth+1)-1:0]),
      .ready_o       (in_ready_o[index]),
      .window_valid_o(window_valid[index]),
      .window_keys_o (window_key[index]),
      .window_lens_o (window_len[index]),
      .read_ptr_o    (buffer_ptr),
      .pop_i         (chosen[index]),
      .free_i        (free[index]),
      .read_base_i   (sel_base_q[index][InPtrWidth-1:0]),
      .read_offset_i (sel_offset_q),
      .read_data_o   (read[index])
    );

    assign read_ptr[index] = ptr_t'(buffer_ptr);

    if (InPtrWidth < PtrWidth) begin : g_unused_base
      logic unused_base;
      assign unused_base = ^sel_base_q[index][PtrWidth-1:InPtrWidth];
    end
  end

  // What an input may still show lies at or above its bound, and above the
  // last key of a full window. A record leaves only at or below that limit
  // of every other input.
  key_t [Inputs-1:0]             limit;
  logic [Inputs-1:0][Window-1:0] eligible;

  always_comb begin
    for (int index = 0; index < Inputs; index++) begin
      limit[index] = window_valid[index][Window-1] ? window_key[index][Window-1] : in_bound_i[index];
    end
    for (int index = 0; index < Inputs; index++) begin
      for (int place = 0; place < Window; place++) begin
        eligible[index][place] = window_valid[index][place];
        for (int other = 0; other < Inputs; other++) begin
          if (other != index && below(limit[other], window_key[index][place])) begin
            eligible[index][place] = 1'b0;
          end
        end
      end
    end
  end

  // ahead[i][n][j][m]: record n of input i goes before record m of input j.
  // One compare per pair of places, ties to the lower input.
  logic [Inputs-1:0][Window-1:0][Inputs-1:0][Window-1:0] ahead;

  always_comb begin
    ahead = '0;
    for (int first = 0; first < Inputs; first++) begin
      for (int second = first + 1; second < Inputs; second++) begin
        for (int place_first = 0; place_first < Window; place_first++) begin
          for (int place_second = 0; place_second < Window; place_second++) begin
            logic second_first;
            second_first = below(window_key[second][place_second], window_key[first][place_first]);
            ahead[first][place_first][second][place_second] =
                window_valid[first][place_first] && !second_first;
            ahead[second][place_second][first][place_first] =
                window_valid[second][place_second] && second_first;
          end
        end
      end
    end
  end

  // With two inputs, the other input's records ahead of a record form a
  // thermometer, framed here by a leading one and a trailing zero. Its
  // edge gives the record's place in the merge without a sum.
  logic [Inputs-1:0][Window-1:0][Window+1:0] ahead_other;

  always_comb begin
    ahead_other = '0;
    for (int index = 0; index < Inputs; index++) begin
      for (int place = 0; place < Window; place++) begin
        ahead_other[index][place][0] = 1'b1;
        if (Inputs == 2) begin
          for (int other_place = 0; other_place < Window; other_place++) begin
            ahead_other[index][place][other_place+1] = ahead[1-index][other_place][index][place];
          end
        end
      end
    end
  end

  // place of each record in the merged order
  rank_t [Inputs-1:0][Window-1:0] rank;

  always_comb begin
    for (int index = 0; index < Inputs; index++) begin
      for (int place = 0; place < Window; place++) begin
        rank[index][place] = rank_t'(place);
        for (int other = 0; other < Inputs; other++) begin
          for (int other_place = 0; other_place < Window; other_place++) begin
            if (other != index) begin
              rank[index][place] = rank[index][place] + rank_t'(ahead[other][other_place][index][place]);
            end
          end
        end
      end
    end
  end

  logic [Inputs-1:0][Window-1:0] leaving;

  // Records that leave: eligible and among the first Width of the merge.
  // With two inputs that is one lookup, whether the other input's record
  // at Width-1-m goes first, and no sum.
  always_comb begin
    for (int index = 0; index < Inputs; index++) begin
      for (int place = 0; place < Window; place++) begin
        logic in_first;
        if (place >= Width) begin
          in_first = 1'b0;
        end else if (Inputs == 1) begin
          in_first = 1'b1;
        end else if (Inputs == 2) begin
          in_first = (Width - 1 - place >= Window)
              || !ahead[1-index][Width-1-place][index][place];
        end else begin
          in_first = 32'(rank[index][place]) < Width;
        end
        leaving[index][place] = eligible[index][place] && in_first;
        chosen[index][place]  = enable && leaving[index][place];
      end
    end
  end

  // merged order: slot s takes the chosen record of rank s
  logic    [Width-1:0] slot_valid;
  from_t   [Width-1:0] slot_from;
  offset_t [Width-1:0] slot_offset;
  key_t    [Width-1:0] slot_key;
  key_t    [Width-1:0] slot_key_now;
  len_t    [Width-1:0] slot_len;
  logic [CountWidth-1:0] count_out;

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      slot_valid[slot]  = 1'b0;
      slot_from[slot]   = '0;
      slot_offset[slot] = '0;
      slot_key[slot]    = '0;
      slot_len[slot]    = '0;
      for (int index = 0; index < Inputs; index++) begin
        for (int place = 0; place < Window && place <= slot; place++) begin
          logic at_slot;
          if (Inputs == 1) begin
            at_slot = place == slot;
          end else if (Inputs == 2) begin
            at_slot = slot - place <= Window && ahead_other[index][place][slot-place]
                && !ahead_other[index][place][slot-place+1];
          end else begin
            at_slot = 32'(rank[index][place]) == slot;
          end
          if (chosen[index][place] && at_slot) begin
            slot_valid[slot]  = 1'b1;
            slot_from[slot]   = slot_from[slot] | from_t'(index);
            slot_offset[slot] = slot_offset[slot] | offset_t'(place);
            slot_key[slot]    = slot_key[slot] | window_key[index][place];
            slot_len[slot]    = slot_len[slot] | window_len[index][place];
          end
        end
      end
      slot_key_now[slot] = slot_key[slot];
      if (step_i) begin
        slot_key[slot] = rebase(slot_key[slot]);
      end
    end
    count_out = '0;
    for (int index = 0; index < Inputs; index++) begin
      count_out = count_out + count_of(chosen[index]);
    end
  end

  // An inner node's selection is read by its parent in the next clock, and
  // the parent sees its keys in that clock. The root's selection is held,
  // with its records in the buffers, until the output register takes it.
  if (Root) begin : g_root_flow
    assign sel_advance = sel_count_q != '0 && out_ready_i;
    assign sel_load    = sel_count_q == '0 || sel_advance;
    assign enable      = sel_load;
  end else begin : g_inner_flow
    assign sel_advance = 1'b1;
    assign sel_load    = 1'b1;
    assign enable      = out_ready_i;
  end

  assign out_count_o = sel_count_q;

  always_comb begin
    for (int index = 0; index < Inputs; index++) begin
      free[index] = sel_advance ? sel_pop_q[index] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_count_q <= '0;
      sel_pop_q   <= '0;
      sel_valid_q <= '0;
    end else if (sel_load) begin
      sel_count_q <= count_out;
      sel_pop_q   <= chosen;
      sel_valid_q <= slot_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_load) begin
      sel_from_q   <= slot_from;
      sel_offset_q <= slot_offset;
      sel_len_q    <= slot_len;
      sel_base_q   <= read_ptr;
    end
    for (int slot = 0; slot < Width; slot++) begin
      if (sel_load) begin
        sel_key_q[slot] <= slot_key[slot];
      end else if (step_i) begin
        sel_key_q[slot] <= rebase(sel_key_q[slot]);
      end
    end
  end

  // Records of the selection. Keys and lengths come from registers, so the
  // parent's window reads no record.
  entry_t [Width-1:0] selected;

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      selected[slot] = '0;
      if (sel_valid_q[slot]) begin
        selected[slot]           = read[sel_from_q[slot]][slot];
        selected[slot].key       = sel_key_q[slot];
        selected[slot].rec.valid = 1'b1;
        selected[slot].rec.len   = sel_len_q[slot];
      end
    end
  end

  assign out_entries_o = selected;

  // Lower bound of what the parent has not seen: the lowest first record
  // that stays in each input after this clock's pops, or that input's bound
  // past its records. The parent sees this clock's selection with the
  // bound, so the bound already passes it. The places are taken from the
  // records that may leave, ahead of the enable, so that the bound stays
  // off the pops' wide fan-out.
  //
  // An input marked in Ahead takes its leaf's bound of this clock in place
  // of the registered one. The leaf's register would pass the sender's bound
  // a clock later, which held a coded command's violation record at the root
  // for a clock. The selection's limits keep the registered bound, so that
  // the port stays off the selection.
  key_t [Inputs-1:0] remaining;
  key_t [Inputs-1:0] beyond;
  key_t              lowest;

  always_comb begin
    for (int index = 0; index < Inputs; index++) begin
      logic [Window:0] place_next;
      beyond[index]    = Ahead[index] ? in_ahead_i[index] : in_bound_i[index];
      place_next       = enable ? edge_of(leaving[index]) : (Window + 1)'(1);
      remaining[index] = '0;
      for (int place = 0; place <= Window; place++) begin
        if (place_next[place]) begin
          remaining[index] = remaining[index]
              | (window_valid[index][place] ? window_key[index][place] : beyond[index]);
        end
      end
    end
    lowest = remaining[0];
    for (int index = 1; index < Inputs; index++) begin
      if (below(remaining[index], lowest)) begin
        lowest = remaining[index];
      end
    end
  end

  for (genvar index = 0; index < Inputs; index++) begin : g_ahead
    if (!Ahead[index]) begin : g_unused_ahead
      logic unused_ahead;
      assign unused_ahead = ^in_ahead_i[index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_bound_o <= '0;
    end else if (jump_i) begin
      out_bound_o <= '0;
    end else begin
      out_bound_o <= step_i ? rebase(lowest) : lowest;
    end
  end

`ifndef SYNTHESIS
  ap_count_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_out) <= Width);

  ap_jump_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jump_i |-> sel_count_q == '0 && !(|{window_valid}));

  ap_selection_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sel_valid_q == Width'((1 << sel_count_q) - 1));

  ap_slots_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_valid == Width'((1 << count_out) - 1));

  for (genvar index = 0; index < Inputs; index++) begin : g_input_checks
    ap_chosen_thermometer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(edge_of(chosen[index])));

    for (genvar place = 0; place < Window; place++) begin : g_window
      ap_within_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        window_valid[index][place] |-> window_key[index][place] <= in_bound_i[index]);
    end
  end

  for (genvar slot = 0; slot < Width; slot++) begin : g_slot_checks
    for (genvar index = 0; index < Inputs; index++) begin : g_other
      ap_slot_below_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_valid[slot] && 32'(slot_from[slot]) != index
        |-> slot_key_now[slot] <= in_bound_i[index]);
    end

    if (slot > 0) begin : g_order
      ap_slot_ordered :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_valid[slot] |-> slot_key_now[slot] >= slot_key_now[slot-1]);
    end

    ap_len_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_valid_q[slot] |-> sel_len_q[slot] == read[sel_from_q[slot]][slot].rec.len);
  end

  key_t chosen_last;

  always_comb begin
    chosen_last = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (slot_valid[slot]) begin
        chosen_last = slot_key_now[slot];
      end
    end
  end

  ap_bound_passes_selection :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_out != '0 && !step_i && !jump_i |=> out_bound_o >= $past(chosen_last));

  if (Root) begin : g_root_checks
    // a held selection keeps its records, and its keys follow the base
    for (genvar slot = 0; slot < Width; slot++) begin : g_held
      ap_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_count_o != '0 && !out_ready_i |=> out_count_o == $past(
          out_count_o
      ) && out_entries_o[slot].rec == $past(
          out_entries_o[slot].rec
      ) && out_entries_o[slot].key == ($past(
          step_i
      ) ? rebase(
          $past(out_entries_o[slot].key)
      ) : $past(
          out_entries_o[slot].key
      )));
    end
  end
`endif

endmodule
