module pd_merger #(
  parameter  pd_pkg::pd_cfg_t Cfg       = pd_pkg::PdDefaultCfg,
  parameter  int unsigned     ViolOut   = 2,
  parameter  int unsigned     RelBits   = 10,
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
  input  logic                                                     out_ready_i,
  output pd_pkg::pd_itime_t                                        out_bound_o
);

  import pd_pkg::*;

  // Leaves: the commands and the violations of each subchannel, then one
  // leaf for the triggers, skid gaps, time loads and statistics, which the
  // trace path merges ahead. The leaves keep their heap places, which only
  // name them. The commands meet in one node of all subchannels, the
  // violations in another, which a node joins to the side leaf, and the
  // root takes the commands and the join. The side leaf's bound trails the
  // commands, so it meets a single node below the root.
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

  // merge base, in units of 2^RelBits CK
  hi_t                         base_hi_q;
  hi_t                         base_next_hi_q;
  logic                        step_q;
  logic                        jump;
  logic                        step;

  // streams between heap positions
  entry_t [    Width-1:0]      stream_entries [HeapSize];
  logic   [WidthBits-1:0]      stream_count   [HeapSize];
  key_t                        stream_bound   [HeapSize];
  key_t                        stream_ahead   [HeapSize];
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
      .ahead_bound_o (stream_ahead[Position]),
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
      assign stream_ahead[HeapLeaves+slot]   = '1;
      assign stream_ready[HeapLeaves+slot]   = 1'b0;
    end
  end

  for (genvar position = 0; position < HeapLeaves; position++) begin : g_inner_streams
    assign stream_entries[position] = '0;
    assign stream_count[position]   = '0;
    assign stream_bound[position]   = '1;
    assign stream_ahead[position]   = '1;
    assign stream_ready[position]   = 1'b0;
  end

  assign src_credit_o = leaf_taken_q;

  // only the commands' node reads its leaves' bounds of the clock
  logic unused_ahead;

  always_comb begin
    unused_ahead = 1'b0;
    for (int leaf = NumSubch; leaf < NumLeaves; leaf++) begin
      unused_ahead = unused_ahead ^ (^stream_ahead[HeapLeaves+leaf_slot(leaf)]);
    end
  end

  // inner nodes
  localparam int unsigned ViolWidth = (NumSubch * ViolOut > Width) ? Width : NumSubch * ViolOut;
  localparam int unsigned JoinWidth = (ViolWidth + 1 > Width) ? Width : ViolWidth + 1;

  // Two inputs see a whole output's keys each. Wider nodes see one batch of
  // each input, so that the selection stays within a clock, and a backlog
  // of one subchannel drains at its leaf's width.
  localparam int unsigned CommandWindow = (NumSubch > 2) ? LeafMax : Width;
  localparam int unsigned ViolWindow = (NumSubch > 2) ? ViolOut : ViolWidth;
  localparam int unsigned CommandCount = $clog2(LeafMax + 1);
  localparam int unsigned ViolCount = $clog2(ViolOut + 1);
  localparam int unsigned WidthCount = $clog2(Width + 1);
  localparam int unsigned ViolWidthCount = $clog2(ViolWidth + 1);
  localparam int unsigned JoinCount = $clog2(JoinWidth + 1);
  localparam int unsigned SideLeaf = NumLeaves - 1;

  function automatic int unsigned leaf_position(int unsigned leaf);
    return HeapLeaves + leaf_slot(leaf);
  endfunction

  // commands of every subchannel
  entry_t [NumSubch-1:0][LeafMax-1:0] command_entries;
  logic   [NumSubch-1:0][CommandCount-1:0] command_counts;
  key_t   [NumSubch-1:0]              command_bounds;
  key_t   [NumSubch-1:0]              command_aheads;
  logic   [NumSubch-1:0]              command_ready;
  entry_t [   Width-1:0]              commands;
  logic   [WidthCount-1:0]            commands_count;
  key_t                               commands_bound;
  logic                               commands_ready;

  // violations of every subchannel
  entry_t [NumSubch-1:0][ViolOut-1:0] viol_entries;
  logic   [NumSubch-1:0][ViolCount-1:0] viol_counts;
  key_t   [NumSubch-1:0]              viol_bounds;
  logic   [NumSubch-1:0]              viol_ready;
  entry_t [ViolWidth-1:0]             violations;
  logic   [ViolWidthCount-1:0]        violations_count;
  key_t                               violations_bound;
  logic                               violations_ready;

  // violations with the side leaf
  entry_t [1:0][ViolWidth-1:0]        join_entries;
  logic   [1:0][ViolWidthCount-1:0]   join_counts;
  key_t   [1:0]                       join_bounds;
  logic   [1:0]                       join_ready;
  entry_t [JoinWidth-1:0]             joined;
  logic   [JoinCount-1:0]             joined_count;
  key_t                               joined_bound;
  logic                               joined_ready;

  // root
  entry_t [1:0][Width-1:0]            root_entries;
  logic   [1:0][WidthCount-1:0]       root_counts;
  key_t   [1:0]                       root_bounds;
  logic   [1:0]                       root_ready;
  entry_t [Width-1:0]                 root_out;
  logic   [WidthCount-1:0]            root_count;
  key_t                               root_bound;
  logic                               out_load;

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_leaf_streams
    localparam int unsigned CommandAt = leaf_position(subch);
    localparam int unsigned ViolAt = leaf_position(NumSubch + subch);

    assign command_entries[subch] = stream_entries[CommandAt][LeafMax-1:0];
    assign command_counts[subch]  = stream_count[CommandAt][CommandCount-1:0];
    assign command_bounds[subch]  = stream_bound[CommandAt];
    assign command_aheads[subch]  = stream_ahead[CommandAt];
    assign stream_ready[CommandAt] = command_ready[subch];

    assign viol_entries[subch]    = stream_entries[ViolAt][ViolOut-1:0];
    assign viol_counts[subch]     = stream_count[ViolAt][ViolCount-1:0];
    assign viol_bounds[subch]     = stream_bound[ViolAt];
    assign stream_ready[ViolAt]   = viol_ready[subch];
  end

  pd_merge_node #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .Inputs  (NumSubch),
    .WidthIn (LeafMax),
    .Direct  ({NumSubch{1'b1}}),
    .Ahead   ({NumSubch{1'b1}}),
    .Window  (CommandWindow),
    .Width   (Width)
  ) u_commands (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .step_i       (step),
    .jump_i       (jump),
    .in_entries_i (command_entries),
    .in_count_i   (command_counts),
    .in_bound_i   (command_bounds),
    .in_ahead_i   (command_aheads),
    .in_ready_o   (command_ready),
    .out_entries_o(commands),
    .out_count_o  (commands_count),
    .out_bound_o  (commands_bound),
    .out_ready_i  (commands_ready)
  );

  pd_merge_node #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .Inputs  (NumSubch),
    .WidthIn (ViolOut),
    .Direct  ({NumSubch{1'b1}}),
    .Window  (ViolWindow),
    .Width   (ViolWidth)
  ) u_violations (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .step_i       (step),
    .jump_i       (jump),
    .in_entries_i (viol_entries),
    .in_count_i   (viol_counts),
    .in_bound_i   (viol_bounds),
    .in_ahead_i   (viol_bounds),
    .in_ready_o   (viol_ready),
    .out_entries_o(violations),
    .out_count_o  (violations_count),
    .out_bound_o  (violations_bound),
    .out_ready_i  (violations_ready)
  );

  // The side leaf's bound reaches the root through this node's bound
  // register alone.
  localparam int unsigned SideAt = leaf_position(SideLeaf);

  always_comb begin
    join_entries       = '0;
    join_counts        = '0;
    join_entries[0]    = violations;
    join_counts[0]     = violations_count;
    join_entries[1][0] = stream_entries[SideAt][0];
    join_counts[1][0]  = stream_count[SideAt][0];
  end

  assign join_bounds[0]         = violations_bound;
  assign join_bounds[1]         = stream_bound[SideAt];
  assign violations_ready       = join_ready[0];
  assign stream_ready[SideAt]   = join_ready[1];

  pd_merge_node #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .Inputs  (2),
    .WidthIn (ViolWidth),
    .InWidths({8'd1, 8'(ViolWidth)}),
    .Direct  (2'b10),
    .Window  (JoinWidth),
    .Width   (JoinWidth)
  ) u_join (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .step_i       (step),
    .jump_i       (jump),
    .in_entries_i (join_entries),
    .in_count_i   (join_counts),
    .in_bound_i   (join_bounds),
    .in_ahead_i   (join_bounds),
    .in_ready_o   (join_ready),
    .out_entries_o(joined),
    .out_count_o  (joined_count),
    .out_bound_o  (joined_bound),
    .out_ready_i  (joined_ready)
  );

  always_comb begin
    root_entries                   = '0;
    root_counts                    = '0;
    root_entries[0]                = commands;
    root_counts[0]                 = commands_count;
    root_entries[1][JoinWidth-1:0] = joined;
    root_counts[1][JoinCount-1:0]  = joined_count;
  end

  assign root_bounds[0] = commands_bound;
  assign root_bounds[1] = joined_bound;
  assign commands_ready = root_ready[0];
  assign joined_ready   = root_ready[1];

  pd_merge_node #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .Inputs  (2),
    .WidthIn (Width),
    .InWidths({8'(JoinWidth), 8'(Width)}),
    .Direct  (2'b00),
    .Window  (Width),
    .Width   (Width),
    .Root    (1'b1)
  ) u_root (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .step_i       (step),
    .jump_i       (jump),
    .in_entries_i (root_entries),
    .in_count_i   (root_counts),
    .in_bound_i   (root_bounds),
    .in_ahead_i   (root_bounds),
    .in_ready_o   (root_ready),
    .out_entries_o(root_out),
    .out_count_o  (root_count),
    .out_bound_o  (root_bound),
    .out_ready_i  (out_load)
  );

  // output register, loaded from the root's selection while it is empty or
  // the packer takes its bundle
  pd_rec_t [Width-1:0] out_recs_q;
  logic                out_valid_q;

  assign out_load = !out_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= root_count != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      for (int slot = 0; slot < Width; slot++) begin
        out_recs_q[slot] <= root_out[slot].rec;
      end
    end
  end

  assign out_recs_o  = out_recs_q;
  assign out_valid_o = out_valid_q;

  // Bound behind the output register: the root's first selected key while
  // it holds a selection, else the root's bound. Both keys are registers
  // relative to the base of their clock, and a key past the second window
  // reads as the end of it. A step of the base clamps the keys of the block
  // it leaves to zero, so a zero key keeps the bound of the clock before,
  // which no record still to come is below.
  logic [RelWidth-1:0] behind_rel;
  pd_itime_t           behind_itime;
  pd_itime_t           out_bound_q;

  assign behind_rel = (root_count != '0) ? root_out[0].key[KeyWidth-1-:RelWidth] :
      root_bound[KeyWidth-1-:RelWidth];

  always_comb begin
    case (behind_rel[RelWidth-1-:2])
      2'b00:   behind_itime = {base_hi_q, behind_rel[RelBits-1:0]};
      2'b01:   behind_itime = {base_next_hi_q, behind_rel[RelBits-1:0]};
      default: behind_itime = {base_next_hi_q, {RelBits{1'b1}}};
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_bound_q <= '0;
    end else if (behind_rel != '0) begin
      out_bound_q <= behind_itime;
    end
  end

  assign out_bound_o = out_bound_q;

  // the class and subchannel of the root's bound are not needed
  logic unused_root_tag;
  assign unused_root_tag = ^root_bound[KeyWidth-RelWidth-1:0];

  // Records in the nodes, counted a clock after their take so that the
  // takes stay off this path, until they leave the root's selection for the
  // output register. Records taken in the clock before are seen apart.
  logic [TreeCountWidth-1:0] in_tree_q;
  logic [TreeCountWidth-1:0] taken;
  logic [TreeCountWidth-1:0] moved;
  logic                      leaves_empty;

  always_comb begin
    taken = '0;
    for (int leaf = 0; leaf < NumLeaves; leaf++) begin
      taken = taken + TreeCountWidth'(leaf_taken_q[leaf]);
    end
  end

  assign leaves_empty = taken == '0;
  assign moved        = out_load ? TreeCountWidth'(root_count) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tree_q <= '0;
    end else begin
      in_tree_q <= in_tree_q + taken - moved;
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

  // The base steps when the root has selected a record of the second
  // window, read from its registered keys, and jumps to the lowest watermark
  // when the tree and the output are empty. Both only ever move it up to a
  // value that no record still to come can be below.
  hi_t  low_q;
  hi_t  low_next_q;
  logic low_above_q;
  logic base_settled_q;
  logic root_second;

  always_comb begin
    root_second = 1'b0;
    for (int slot = 0; slot < Width; slot++) begin
      if (root_out[slot].rec.valid && root_out[slot].key[KeyWidth-1-:2] == 2'b01) begin
        root_second = 1'b1;
      end
    end
  end

  assign jump = low_above_q && base_settled_q && in_tree_q == '0 && leaves_empty && !out_valid_o;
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
      step_q         <= root_second && !step && !jump;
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
    32'(in_tree_q) + 32'(taken) >= 32'(moved));

  ap_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_recs_o
  ));

  // a bundle that enters the output register is never below the bound
  ap_out_bound_below :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(out_load) && out_valid_o |-> out_recs_o[0].itime >= out_bound_o)
  else $error("pd_merger: record at %0d entered the output below the bound %0d",
              out_recs_o[0].itime, out_bound_o);

  // the root's selection in the clock it is made, before a step it causes
  logic root_loaded_q;
  logic root_fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_loaded_q <= 1'b0;
    end else begin
      root_loaded_q <= root_count == '0 || out_load;
    end
  end

  assign root_fresh = root_loaded_q && root_count != '0;

  for (genvar slot = 0; slot < Width; slot++) begin : g_out_checks
    ap_out_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      root_fresh && root_out[slot].rec.valid
      |-> root_out[slot].rec.itime[ITimeWidth-1:RelBits] == base_hi_q
          || root_out[slot].rec.itime[ITimeWidth-1:RelBits] == base_next_hi_q);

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
