module pd_merger #(
  parameter  pd_pkg::pd_cfg_t Cfg       = pd_pkg::PdDefaultCfg,
  parameter  int unsigned     ViolOut   = 2,
  parameter  int unsigned     RelBits   = 10,
  parameter  int unsigned     FuseWidth = 5,
  localparam int unsigned     NumLeaves = 2 * Cfg.NumSubch + 1,
  localparam int unsigned     LeafMax   = pd_pkg::NumLanes + 1,
  localparam int unsigned     SendMax   = pd_pkg::CmdSendMax,
  localparam int unsigned     MergeOut  = pd_pkg::merge_out(Cfg.NumSubch)
) (
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,
  input  pd_pkg::pd_rec_t   [          NumLeaves-1:0][SendMax-1:0] src_recs_i,
  input  pd_pkg::pd_itime_t [          NumLeaves-1:0]              src_bound_i,
  input  pd_pkg::pd_itime_t                                        trig_bound_i,
  output logic              [          NumLeaves-1:0][        2:0] src_credit_o,
  output pd_pkg::pd_rec_t   [           MergeOut-1:0]              out_recs_o,
  output logic                                                     out_valid_o,
  input  logic                                                     out_ready_i
);

  import pd_pkg::*;

  // Leaves: the commands and the violations of each subchannel, then one
  // leaf for the triggers, skid gaps, time loads and statistics, which the
  // trace path merges ahead. They sit in a heap with holes, and a node with
  // one empty side passes the other through at no cost. The commands merge
  // under one side of the root, and the violations with the side leaf under
  // the other. The side leaf's bound trails the commands by the sequencer's
  // latency, so it meets a single node below the root.
  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned SubchLevels = $clog2(NumSubch);
  localparam int unsigned Levels = 2 + SubchLevels;
  localparam int unsigned HeapLeaves = 1 << Levels;
  localparam int unsigned HeapSize = 2 * HeapLeaves;
  localparam int unsigned WmLevels = $clog2(NumLeaves);
  localparam int unsigned WmLeaves = 1 << WmLevels;
  localparam int unsigned Width = MergeOut;
  localparam int unsigned WidthBits = $clog2(Width + 1);
  localparam int unsigned RelWidth = RelBits + 2;
  localparam int unsigned KeyWidth = RelWidth + $bits(pd_class_e) + $bits(pd_subch_t);
  localparam int unsigned HiWidth = ITimeWidth - RelBits;
  localparam int unsigned TreeCountWidth = 16;

  // heap slot of a subtree's leaf, carried down its leftmost branch
  function automatic int unsigned subtree_slot(int unsigned position, int unsigned level,
                                               int unsigned span, int unsigned index);
    return (((position << span) + index) << (Levels - level - span)) - HeapLeaves;
  endfunction

  // commands under node 2, violations under node 6, the side leaf at 7
  function automatic int unsigned leaf_slot(int unsigned leaf);
    if (leaf < NumSubch) begin
      return subtree_slot(2, 1, SubchLevels, leaf);
    end else if (leaf < 2 * NumSubch) begin
      return subtree_slot(6, 2, SubchLevels, leaf - NumSubch);
    end
    return subtree_slot(7, 2, 0, 0);
  endfunction

  // leaf at a heap slot, or NumLeaves for a hole
  function automatic int unsigned slot_leaf(int unsigned slot);
    for (int unsigned leaf = 0; leaf < NumLeaves; leaf++) begin
      if (leaf_slot(leaf) == slot) begin
        return leaf;
      end
    end
    return NumLeaves;
  endfunction

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [HiWidth-1:0] hi_t;

  // An entry fills whole 32-bit words, so that simulators copy it word by
  // word. The spare bits are constant and synthesis removes them.
  localparam int unsigned SpareWidth = 32 - (KeyWidth + $bits(pd_rec_t)) % 32;

  typedef struct packed {
    logic [SpareWidth-1:0] spare;
    key_t                  key;
    pd_rec_t               rec;
  } entry_t;

  typedef logic [HeapSize-1:0][7:0] width_table_t;

  function automatic int unsigned leaf_width(int unsigned leaf);
    if (leaf < NumSubch) begin
      return LeafMax;
    end else if (leaf < 2 * NumSubch) begin
      return ViolOut;
    end else if (leaf < NumLeaves) begin
      return 1;
    end
    return 0;
  endfunction

  // records a source sends in one clock, and the credits it holds
  function automatic int unsigned send_width(int unsigned leaf);
    if (leaf < NumSubch) begin
      return SendMax;
    end else if (leaf < 2 * NumSubch) begin
      return ViolOut;
    end
    return 1;
  endfunction

  function automatic int unsigned credits_of(int unsigned leaf);
    return 2 * send_width(leaf);
  endfunction

  function automatic width_table_t width_table();
    width_table_t widths;
    widths = '0;
    for (int unsigned slot = 0; slot < HeapLeaves; slot++) begin
      widths[HeapLeaves+slot] = 8'(leaf_width(slot_leaf(slot)));
    end
    for (int unsigned node = HeapLeaves - 1; node >= 1; node--) begin
      int unsigned sum;
      sum = int'(widths[2*node]) + int'(widths[2*node+1]);
      widths[node] = 8'((sum > Width) ? Width : sum);
    end
    return widths;
  endfunction

  localparam width_table_t Widths = width_table();

  // A node with one empty side passes the other through, so its parent reads
  // the stream where it is made.
  function automatic int unsigned made_at(int unsigned position);
    int unsigned index;
    index = position;
    while (index < HeapLeaves && (Widths[2*index] == '0 || Widths[2*index+1] == '0)) begin
      index = (Widths[2*index] != '0) ? 2 * index : 2 * index + 1;
    end
    return index;
  endfunction

  // merge base, in units of 2^RelBits CK
  hi_t                         base_hi_q;
  hi_t                         base_next_hi_q;
  logic                        step_q;
  logic                        jump;
  logic                        step;
  logic                        root_valid;

  // streams between heap positions
  entry_t [    Width-1:0]      stream_entries [HeapSize];
  logic   [WidthBits-1:0]      stream_count   [HeapSize];
  key_t                        stream_bound   [HeapSize];
  logic                        stream_ready   [HeapSize];

  // Leaves. Each takes a credit push from its source into a queue of
  // credits_of() entries, twice what the source sends in a clock, so that a
  // source can send its full width every clock across the credits' round
  // trip. A leaf's credit return is the count it passed on in the clock
  // before, so it also serves as the count of records that entered the tree.
  logic   [NumLeaves-1:0][2:0] leaf_taken_q;
  hi_t    [NumLeaves-1:0]      leaf_wm_hi;

  for (genvar leaf = 0; leaf < NumLeaves; leaf++) begin : g_leaf
    localparam int unsigned Position = HeapLeaves + leaf_slot(leaf);
    localparam int unsigned LeafWidth = int'(Widths[Position]);
    localparam int unsigned InWidth = send_width(leaf);

    logic   [$clog2(LeafWidth+1)-1:0] credit;
    entry_t [          LeafWidth-1:0] entries;
    logic   [$clog2(LeafWidth+1)-1:0] count;

    pd_merge_leaf #(
      .entry_t  (entry_t),
      .KeyWidth (KeyWidth),
      .RelBits  (RelBits),
      .InWidth  (InWidth),
      .Width    (LeafWidth),
      .Depth    (credits_of(leaf)),
      .BoundLate(1'b0),
      .TrigBound(leaf == NumLeaves - 1)
    ) u_leaf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (step),
      .jump_i        (jump),
      .base_hi_i     (base_hi_q),
      .base_next_hi_i(base_next_hi_q),
      .recs_i        (src_recs_i[leaf][InWidth-1:0]),
      .bound_i       (src_bound_i[leaf]),
      .trig_bound_i  (trig_bound_i),
      .credit_o      (credit),
      .ready_i       (stream_ready[Position]),
      .out_entries_o (entries),
      .out_count_o   (count),
      .out_bound_o   (stream_bound[Position]),
      .wm_hi_o       (leaf_wm_hi[leaf])
    );

    always_comb begin
      leaf_taken_q[leaf] = '0;
      leaf_taken_q[leaf][$bits(credit)-1:0] = credit;
    end

    if (InWidth < SendMax) begin : g_narrow
      logic unused_slots;
      assign unused_slots = ^src_recs_i[leaf][SendMax-1:InWidth];
    end

    always_comb begin
      stream_entries[Position] = '0;
      stream_entries[Position][LeafWidth-1:0] = entries;
      stream_count[Position] = '0;
      stream_count[Position][$bits(count)-1:0] = count;
    end
  end

  for (genvar slot = 0; slot < HeapLeaves; slot++) begin : g_hole
    if (slot_leaf(slot) == NumLeaves) begin : g_unused
      assign stream_entries[HeapLeaves+slot] = '0;
      assign stream_count[HeapLeaves+slot]   = '0;
      assign stream_bound[HeapLeaves+slot]   = '1;
      assign stream_ready[HeapLeaves+slot]   = 1'b0;
    end
  end

  assign src_credit_o = leaf_taken_q;

  // A narrow inner node selects and hands on in one clock, like a leaf.
  function automatic bit fused(int unsigned position);
    return position > 1 && position < HeapLeaves && Widths[2*position] != '0
        && Widths[2*position+1] != '0 && int'(Widths[position]) <= FuseWidth;
  endfunction

  // merge nodes
  for (genvar node = 1; node < HeapLeaves; node++) begin : g_node
    localparam int unsigned Left = made_at(2 * node);
    localparam int unsigned Right = made_at(2 * node + 1);
    localparam int unsigned NodeWidth = int'(Widths[node]);
    localparam int unsigned LeftWidth = int'(Widths[2*node]);
    localparam int unsigned RightWidth = int'(Widths[2*node+1]);

    if (LeftWidth != 0 && RightWidth != 0) begin : g_merge
      entry_t [          NodeWidth-1:0] entries;
      logic   [$clog2(NodeWidth+1)-1:0] count;

      pd_merge_node #(
        .entry_t (entry_t),
        .KeyWidth(KeyWidth),
        .RelBits (RelBits),
        .Width   (NodeWidth),
        .WidthA  (LeftWidth),
        .WidthB  (RightWidth),
        .Root    (node == 1),
        .Fused   (fused(node)),
        .DirectA (Left >= HeapLeaves || fused(Left)),
        .DirectB (Right >= HeapLeaves || fused(Right))
      ) u_node (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .step_i       (step),
        .jump_i       (jump),
        .a_entries_i  (stream_entries[Left][LeftWidth-1:0]),
        .a_count_i    (stream_count[Left][$clog2(LeftWidth+1)-1:0]),
        .a_bound_i    (stream_bound[Left]),
        .a_ready_o    (stream_ready[Left]),
        .b_entries_i  (stream_entries[Right][RightWidth-1:0]),
        .b_count_i    (stream_count[Right][$clog2(RightWidth+1)-1:0]),
        .b_bound_i    (stream_bound[Right]),
        .b_ready_o    (stream_ready[Right]),
        .out_entries_o(entries),
        .out_count_o  (count),
        .out_bound_o  (stream_bound[node]),
        .out_ready_i  (stream_ready[node])
      );

      always_comb begin
        stream_entries[node] = '0;
        stream_entries[node][NodeWidth-1:0] = entries;
        stream_count[node] = '0;
        stream_count[node][$bits(count)-1:0] = count;
      end

      // read apart from the stream arrays, which the leaves' takes also drive
      if (node == 1) begin : g_root_valid
        assign root_valid = count != '0;
      end
    end else begin : g_pass
      assign stream_entries[node] = '0;
      assign stream_count[node]   = '0;
      assign stream_bound[node]   = '1;
      assign stream_ready[node]   = 1'b0;
    end
  end

  assign stream_entries[0] = '0;
  assign stream_count[0]   = '0;
  assign stream_bound[0]   = '1;
  assign stream_ready[0]   = 1'b0;

  // Output register. The root's selection moves in when the register is
  // empty or handed on in this clock.
  pd_rec_t [Width-1:0] root_recs;
  logic                root_ready;
  logic                out_valid_q;
  pd_rec_t [Width-1:0] out_recs_q;

  assign root_ready      = !out_valid_q || out_ready_i;
  assign stream_ready[1] = root_ready;

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      root_recs[slot] = stream_entries[1][slot].rec;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (root_ready) begin
      out_valid_q <= root_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_ready) begin
      out_recs_q <= root_recs;
    end
  end

  assign out_recs_o  = out_recs_q;
  assign out_valid_o = out_valid_q;

  // Records in the nodes, counted a clock after their take so that the
  // takes stay off this path, and counted high while a root batch is
  // settled. Records taken in the clock before are seen apart.
  logic                      root_took_q;
  logic                      root_fresh;
  logic [TreeCountWidth-1:0] in_tree_q;
  logic [TreeCountWidth-1:0] taken;
  logic                      leaves_empty;

  always_comb begin
    taken = '0;
    for (int leaf = 0; leaf < NumLeaves; leaf++) begin
      taken = taken + TreeCountWidth'(leaf_taken_q[leaf]);
    end
  end

  assign leaves_empty = taken == '0;

  assign root_fresh   = root_took_q && root_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_took_q <= 1'b0;
      in_tree_q   <= '0;
    end else begin
      root_took_q <= !root_valid || root_ready;
      in_tree_q   <= in_tree_q + taken - (root_fresh ? TreeCountWidth'(stream_count[1]) : '0);
    end
  end

  // lowest leaf watermark, one tree level per clock
  hi_t wm_level_q[WmLevels+1][WmLeaves];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int level = 0; level <= WmLevels; level++) begin
        for (int index = 0; index < WmLeaves; index++) begin
          wm_level_q[level][index] <= '0;
        end
      end
    end else begin
      for (int index = 0; index < WmLeaves; index++) begin
        wm_level_q[0][index] <= (index < NumLeaves) ? leaf_wm_hi[index] : '1;
      end
      for (int level = 1; level <= WmLevels; level++) begin
        for (int index = 0; index < (WmLeaves >> level); index++) begin
          hi_t left;
          hi_t right;
          left  = wm_level_q[level-1][2*index];
          right = wm_level_q[level-1][2*index+1];
          wm_level_q[level][index] <= (left < right) ? left : right;
        end
      end
    end
  end

  // The base steps when the root has emitted a record of the second window,
  // and jumps to the lowest watermark when the tree and the output are empty.
  // Both only ever move it up to a value that no record still to come can be
  // below.
  hi_t  low_q;
  hi_t  low_next_q;
  logic low_above_q;
  logic base_settled_q;
  hi_t  last_hi;

  always_comb begin
    last_hi = root_recs[0].itime[ITimeWidth-1:RelBits];
    for (int slot = 1; slot < Width; slot++) begin
      if (root_recs[slot].valid) begin
        last_hi = root_recs[slot].itime[ITimeWidth-1:RelBits];
      end
    end
  end

  assign jump = low_above_q && base_settled_q && in_tree_q == '0 && leaves_empty && !root_valid;
  assign step = step_q && !jump;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_hi_q      <= '0;
      base_next_hi_q <= hi_t'(1);
      step_q         <= 1'b0;
      low_q          <= '0;
      low_next_q     <= hi_t'(1);
      low_above_q    <= 1'b0;
      base_settled_q <= 1'b0;
    end else begin
      if (jump) begin
        base_hi_q      <= low_q;
        base_next_hi_q <= low_next_q;
      end else if (step) begin
        base_hi_q      <= base_next_hi_q;
        base_next_hi_q <= base_next_hi_q + 1'b1;
      end
      step_q         <= root_valid && last_hi == base_next_hi_q && !step && !jump;
      low_q          <= wm_level_q[WmLevels][0];
      low_next_q     <= wm_level_q[WmLevels][0] + 1'b1;
      low_above_q    <= wm_level_q[WmLevels][0] > base_hi_q;
      base_settled_q <= !step && !jump;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (int'(Widths[1]) <= Width);
    assert (RelBits >= 4 && RelBits < ITimeWidth - 8);
  end

  function automatic logic [ITimeWidth+5:0] full_key(pd_itime_t itime, pd_class_e cls,
                                                     pd_subch_t subch);
    return {itime, cls, subch};
  endfunction

  ap_base_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) base_next_hi_q == base_hi_q + 1'b1);

  ap_base_monotone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> base_hi_q >= $past(base_hi_q));

  ap_tree_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(in_tree_q) + 32'(taken) >= (root_fresh ? 32'(stream_count[1]) : 0));

  ap_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_recs_o
  ));

  for (genvar slot = 0; slot < Width; slot++) begin : g_out_checks
    ap_out_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      root_fresh && root_recs[slot].valid
      |-> root_recs[slot].itime[ITimeWidth-1:RelBits] == base_hi_q
          || root_recs[slot].itime[ITimeWidth-1:RelBits] == base_next_hi_q);

    if (slot > 0) begin : g_order
      ap_out_packed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_recs_o[slot].valid |-> out_recs_o[slot-1].valid);

      ap_out_ordered :
      assert property (@(posedge clk_i) disable iff (!rst_ni) out_recs_o[slot].valid |-> full_key(
          out_recs_o[slot].itime, out_recs_o[slot].cls, out_recs_o[slot].subch
      ) >= full_key(
          out_recs_o[slot-1].itime, out_recs_o[slot-1].cls, out_recs_o[slot-1].subch
      ));
    end
  end

  // order across batches
  logic [ITimeWidth+5:0] last_key_q;
  logic                  last_key_valid_q;
  logic [ITimeWidth+5:0] batch_last_key;

  always_comb begin
    batch_last_key = full_key(out_recs_o[0].itime, out_recs_o[0].cls, out_recs_o[0].subch);
    for (int slot = 1; slot < Width; slot++) begin
      if (out_recs_o[slot].valid) begin
        batch_last_key =
            full_key(out_recs_o[slot].itime, out_recs_o[slot].cls, out_recs_o[slot].subch);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_key_valid_q <= 1'b0;
      last_key_q       <= '0;
    end else if (out_valid_o && out_ready_i) begin
      last_key_valid_q <= 1'b1;
      last_key_q       <= batch_last_key;
    end
  end

  ap_batches_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && last_key_valid_q |-> full_key(
      out_recs_o[0].itime, out_recs_o[0].cls, out_recs_o[0].subch
  ) >= last_key_q);
`endif

endmodule
