module pd_merge_node #(
  parameter  type         entry_t     = logic,
  parameter  int unsigned KeyWidth    = 18,
  parameter  int unsigned RelBits     = 10,
  parameter  int unsigned Width       = 10,
  parameter  int unsigned WidthA      = 10,
  parameter  int unsigned WidthB      = 10,
  parameter  bit          Root        = 1'b0,
  // the selection goes to the parent in its own clock (a small inner node)
  parameter  bit          Fused       = 1'b0,
  parameter  bit          DirectA     = 1'b0,
  parameter  bit          DirectB     = 1'b0,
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
  localparam int unsigned LenWidth = 6;
  localparam int unsigned OffsetWidth = (Width > 1) ? $clog2(Width) : 1;
  localparam int unsigned PtrWidthA = $clog2(2 * Width + 3 * WidthA);
  localparam int unsigned PtrWidthB = $clog2(2 * Width + 3 * WidthB);

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [RelWidth-1:0] rel_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [LenWidth-1:0] len_t;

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

  // A thermometer's count is the place of its edge, so no adder is needed.
  function automatic logic [CountWidth-1:0] edge_of(logic [Width-1:0] thermometer);
    logic [CountWidth-1:0] place;
    place = '0;
    for (int index = 0; index <= Width; index++) begin
      if ((index == 0 || thermometer[index-1]) && (index == Width || !thermometer[index])) begin
        place = place | CountWidth'(index);
      end
    end
    return place;
  endfunction

  // selection stage: which records left in the last clock, and from where
  logic                     sel_load;
  logic                     sel_advance;
  logic    [CountWidth-1:0] sel_count_q;
  logic    [CountWidth-1:0] sel_count_a_q;
  logic    [CountWidth-1:0] sel_count_b_q;
  logic    [     Width-1:0] sel_valid_q;
  logic    [     Width-1:0] sel_from_a_q;
  offset_t [     Width-1:0] sel_offset_q;
  key_t    [     Width-1:0] sel_key_q;
  logic    [ PtrWidthA-1:0] sel_base_a_q;
  logic    [ PtrWidthB-1:0] sel_base_b_q;

  // what leaves in this clock: the registered selection, or for a fused
  // node the choice of this clock
  logic    [     Width-1:0] leave_valid;
  logic    [     Width-1:0] leave_from_a;
  key_t    [     Width-1:0] leave_key;
  logic    [ PtrWidthA-1:0] read_base_a;
  logic    [ PtrWidthB-1:0] read_base_b;
  offset_t [     Width-1:0] read_offset;

  // input buffers
  logic    [     Width-1:0] valid_a;
  logic    [     Width-1:0] valid_b;
  key_t    [     Width-1:0] key_a;
  key_t    [     Width-1:0] key_b;
  len_t    [     Width-1:0] len_a;
  len_t    [     Width-1:0] len_b;
  logic    [ PtrWidthA-1:0] read_ptr_a;
  logic    [ PtrWidthB-1:0] read_ptr_b;
  entry_t  [     Width-1:0] read_a;
  entry_t  [     Width-1:0] read_b;
  logic    [CountWidth-1:0] pop_a;
  logic    [CountWidth-1:0] pop_b;
  logic    [CountWidth-1:0] free_a;
  logic    [CountWidth-1:0] free_b;

  pd_merge_buffer #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .WidthIn (WidthA),
    .Window  (Width),
    .Direct  (DirectA)
  ) u_buffer_a (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .step_i        (step_i),
    .in_entries_i  (a_entries_i),
    .in_count_i    (a_count_i),
    .ready_o       (a_ready_o),
    .window_valid_o(valid_a),
    .window_keys_o (key_a),
    .window_lens_o (len_a),
    .read_ptr_o    (read_ptr_a),
    .pop_i         (pop_a),
    .free_i        (free_a),
    .read_base_i   (read_base_a),
    .read_offset_i (read_offset),
    .read_data_o   (read_a)
  );

  pd_merge_buffer #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .WidthIn (WidthB),
    .Window  (Width),
    .Direct  (DirectB)
  ) u_buffer_b (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .step_i        (step_i),
    .in_entries_i  (b_entries_i),
    .in_count_i    (b_count_i),
    .ready_o       (b_ready_o),
    .window_valid_o(valid_b),
    .window_keys_o (key_b),
    .window_lens_o (len_b),
    .read_ptr_o    (read_ptr_b),
    .pop_i         (pop_b),
    .free_i        (free_b),
    .read_base_i   (read_base_b),
    .read_offset_i (read_offset),
    .read_data_o   (read_b)
  );

  // records that may leave: not above the other input's bound
  logic [Width-1:0] free_to_a;
  logic [Width-1:0] free_to_b;

  always_comb begin
    for (int index = 0; index < Width; index++) begin
      free_to_a[index] = valid_a[index] && key_a[index] <= b_bound_i;
      free_to_b[index] = valid_b[index] && key_b[index] <= a_bound_i;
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
        before_a[row][index_a] = free_to_a[index_a] &&
            (!free_to_b[row-1-index_a] || a_first[index_a][row-1-index_a]);
      end
    end
    for (int index_b = 0; index_b < Width; index_b++) begin
      before_b[index_b] = free_to_b[index_b] &&
          (!free_to_a[Width-1-index_b] || !a_first[Width-1-index_b][index_b]);
    end
  end

  // how many leave from each side
  logic                  enable;
  logic [CountWidth-1:0] count_a;
  logic [CountWidth-1:0] count_b;
  logic [CountWidth-1:0] count_out;

  assign count_a   = edge_of(before_a[Width]);
  assign count_b   = edge_of(before_b);
  assign count_out = count_a + count_b;
  assign enable    = sel_load && (Root || out_ready_i);
  assign pop_a     = enable ? count_a : '0;
  assign pop_b     = enable ? count_b : '0;

  // Merged order: slot p takes A's next record when row p+1 holds one more
  // A record than row p, else B's. Only keys and places are chosen here, and
  // the records are read from the buffers in the next clock.
  // Rows and keys are padded to a power of two so that no index runs past
  // them.
  localparam int unsigned Padded = 1 << OffsetWidth;

  logic    [ Width-1:0] choice_from_a;
  offset_t [ Width-1:0] choice_offset;
  key_t    [ Width-1:0] choice_key;
  key_t    [ Width-1:0] choice_key_now;
  len_t    [ Width-1:0] choice_len;
  key_t    [Padded-1:0] padded_a;
  key_t    [Padded-1:0] padded_b;
  len_t    [Padded-1:0] padded_len_a;
  len_t    [Padded-1:0] padded_len_b;

  always_comb begin
    padded_a            = '0;
    padded_b            = '0;
    padded_a[Width-1:0] = key_a;
    padded_b[Width-1:0] = key_b;
    padded_len_a = '0;
    padded_len_b = '0;
    padded_len_a[Width-1:0] = len_a;
    padded_len_b[Width-1:0] = len_b;
    for (int slot = 0; slot < Width; slot++) begin
      offset_t taken_a;
      logic [Padded-1:0] next_row;
      taken_a = offset_t'(edge_of(before_a[slot]));
      next_row = '0;
      next_row[Width-1:0] = before_a[slot+1];
      choice_from_a[slot] = next_row[taken_a];
      choice_offset[slot] = choice_from_a[slot] ? taken_a : offset_t'(slot) - taken_a;
      choice_key[slot]    = choice_from_a[slot] ? padded_a[choice_offset[slot]]
                                                : padded_b[choice_offset[slot]];
      choice_len[slot]    = choice_from_a[slot] ? padded_len_a[choice_offset[slot]]
                                                : padded_len_b[choice_offset[slot]];
      choice_key_now[slot] = choice_key[slot];
      if (step_i) begin
        choice_key[slot] = rebase(choice_key[slot]);
      end
    end
  end

  // An inner node's selection is read by its parent in the next clock. The
  // root's selection is the merger's output and is held, with its records
  // in the buffers, until the packer takes it. The packer registers it, so
  // the root has no output register of its own.
  if (Root) begin : g_root_flow
    assign sel_advance = sel_count_q != '0 && out_ready_i;
    assign sel_load    = sel_count_q == '0 || sel_advance;
    assign out_count_o = sel_count_q;
  end else if (Fused) begin : g_fused_flow
    assign sel_advance = 1'b1;
    assign sel_load    = 1'b1;
    assign out_count_o = enable ? count_out : '0;
  end else begin : g_inner_flow
    assign sel_advance = 1'b1;
    assign sel_load    = 1'b1;
    assign out_count_o = sel_count_q;
  end

  // A fused node's choice is read from the buffers at once, and its records
  // stay held for a clock like those of a registered selection.
  if (Fused) begin : g_fused_read
    always_comb begin
      for (int slot = 0; slot < Width; slot++) begin
        leave_valid[slot] = enable && CountWidth'(slot) < count_out;
      end
    end

    assign leave_from_a = choice_from_a;
    assign leave_key    = choice_key_now;
    assign read_base_a  = read_ptr_a;
    assign read_base_b  = read_ptr_b;
    assign read_offset  = choice_offset;

    logic unused_selection;
    assign unused_selection = ^{sel_valid_q, sel_from_a_q, sel_offset_q, sel_key_q, sel_base_a_q,
                                sel_base_b_q};
  end else begin : g_registered_read
    assign leave_valid  = sel_valid_q;
    assign leave_from_a = sel_from_a_q;
    assign leave_key    = sel_key_q;
    assign read_base_a  = sel_base_a_q;
    assign read_base_b  = sel_base_b_q;
    assign read_offset  = sel_offset_q;

    logic unused_choice;
    assign unused_choice = ^choice_key_now;
  end

  assign free_a = sel_advance ? sel_count_a_q : '0;
  assign free_b = sel_advance ? sel_count_b_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_count_q   <= '0;
      sel_count_a_q <= '0;
      sel_count_b_q <= '0;
      sel_valid_q   <= '0;
    end else if (sel_load) begin
      sel_count_q   <= enable ? count_out : '0;
      sel_count_a_q <= pop_a;
      sel_count_b_q <= pop_b;
      for (int slot = 0; slot < Width; slot++) begin
        sel_valid_q[slot] <= enable && CountWidth'(slot) < count_out;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_load) begin
      sel_from_a_q <= choice_from_a;
      sel_offset_q <= choice_offset;
      sel_base_a_q <= read_ptr_a;
      sel_base_b_q <= read_ptr_b;
    end
    for (int slot = 0; slot < Width; slot++) begin
      if (sel_load) begin
        sel_key_q[slot] <= choice_key[slot];
      end else if (step_i) begin
        sel_key_q[slot] <= rebase(sel_key_q[slot]);
      end
    end
  end

  // The root registers the lengths of its selection, so that the packer
  // can add up the bundle's offsets without waiting for the record reads.
  len_t [Width-1:0] sel_len;

  if (Root) begin : g_root_lengths
    len_t [Width-1:0] sel_len_q;

    always_ff @(posedge clk_i) begin
      if (sel_load) begin
        sel_len_q <= choice_len;
      end
    end

    assign sel_len = sel_len_q;
  end else begin : g_no_lengths
    logic unused_lengths;
    assign unused_lengths = ^choice_len;
    assign sel_len = '0;
  end

  // records of the selection
  entry_t [Width-1:0] selected;

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      selected[slot] = '0;
      if (leave_valid[slot]) begin
        selected[slot]           = leave_from_a[slot] ? read_a[slot] : read_b[slot];
        selected[slot].key       = leave_key[slot];
        selected[slot].rec.valid = 1'b1;
        if (Root) begin
          selected[slot].rec.len = sel_len[slot];
        end
      end
    end
  end

  assign out_entries_o = selected;

  // Lower bound of what the parent has not received yet: the lower of the
  // two heads before this clock's pops, raised to the last record already
  // sent, so that it never falls below a record in the parent's buffer.
  key_t first_a;
  key_t first_b;
  key_t lower_first;
  key_t last_out_q;
  key_t last_out;
  key_t bound_next;

  assign first_a     = valid_a[0] ? key_a[0] : a_bound_i;
  assign first_b     = valid_b[0] ? key_b[0] : b_bound_i;
  assign lower_first = (first_a <= first_b) ? first_a : first_b;

  always_comb begin
    last_out = last_out_q;
    for (int slot = 0; slot < Width; slot++) begin
      if (leave_valid[slot]) begin
        last_out = leave_key[slot];
      end
    end
    bound_next = (lower_first > last_out) ? lower_first : last_out;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_bound_o <= '0;
      last_out_q  <= '0;
    end else if (jump_i) begin
      out_bound_o <= '0;
      last_out_q  <= '0;
    end else begin
      out_bound_o <= step_i ? rebase(bound_next) : bound_next;
      last_out_q  <= step_i ? rebase(last_out) : last_out;
    end
  end

`ifndef SYNTHESIS
  ap_count_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_a) + 32'(count_b) <= Width);

  ap_jump_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jump_i |-> !valid_a[0] && !valid_b[0] && (Fused || sel_count_q == '0));

  initial begin
    assert (!(Fused && Root));
  end

  ap_selection_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sel_valid_q == Width'((1 << sel_count_q) - 1));

  for (genvar index = 0; index < Width; index++) begin : g_window_checks
    ap_a_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_a[index] |-> key_a[index] <= a_bound_i);

    ap_b_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_b[index] |-> key_b[index] <= b_bound_i);
  end

  for (genvar slot = 0; slot < Width; slot++) begin : g_slot_checks
    ap_choice_below_other_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable && CountWidth'(slot) < count_out && !step_i
      |-> choice_key[slot] <= (choice_from_a[slot] ? b_bound_i : a_bound_i));

    if (slot > 0) begin : g_order
      ap_choice_ordered :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        enable && CountWidth'(slot) < count_out && !step_i
        |-> choice_key[slot] >= choice_key[slot-1]);
    end
  end

  if (Root) begin : g_root_len_checks
    for (genvar slot = 0; slot < Width; slot++) begin : g_len
      ap_len_matches :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        sel_valid_q[slot] |-> sel_len[slot] ==
          (sel_from_a_q[slot] ? read_a[slot].rec.len : read_b[slot].rec.len));
    end
  end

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
