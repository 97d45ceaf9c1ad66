module pd_hotrow #(
    localparam int unsigned Entries = pd_stats_pkg::HotEntries,
    localparam int unsigned CountWidth = pd_stats_pkg::HotCountWidth,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       enable_i,
    input  pd_pkg::pd_lanes_t                          lanes_i,
    input  logic                                       close_i,
    input  logic                                       dump_i,
    input  logic                      [IndexWidth-1:0] read_index_i,
    output pd_stats_pkg::pd_hot_key_t                  read_key_o,
    output logic                      [CountWidth-1:0] read_count_o,
    output logic                                       closed_inexact_o,
    output logic                      [           2:0] drop_inc_o
);

  import pd_pkg::*;
  import pd_stats_pkg::*;

  localparam int unsigned QueueDepth = ActQueueDepth;
  localparam int unsigned OccWidth = $clog2(QueueDepth + 1);
  localparam int unsigned Heads = 2;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [Entries-1:0] mask_t;
  typedef logic [OccWidth-1:0] occ_t;

  function automatic mask_t lowest(mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  // ACT queue
  pd_hot_key_t [QueueDepth-1:0] queue_q;
  pd_hot_key_t [QueueDepth-1:0] queue_d;
  occ_t                         occ_q;
  occ_t                         occ_d;
  pd_hot_key_t [  NumLanes-1:0] arrivals;
  int unsigned                  arrival_count;
  int unsigned                  taken;
  int unsigned                  kept;
  int unsigned                  accepted;

  always_comb begin
    arrivals      = '0;
    arrival_count = 0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lanes_i[lane].valid && lanes_i[lane].cmd == CMD_ACT) begin
        arrivals[arrival_count] = '{
            rank: lanes_i[lane].rank,
            bg: lanes_i[lane].bg,
            bank: lanes_i[lane].bank,
            row: lanes_i[lane].addr[RowWidth-1:0]
        };
        arrival_count++;
      end
    end
    if (!enable_i) begin
      arrival_count = 0;
    end

    taken = (int'(occ_q) >= Heads) ? Heads : int'(occ_q);
    kept = int'(occ_q) - taken;
    accepted = (arrival_count > QueueDepth - int'(occ_q)) ? QueueDepth - int'(occ_q) : arrival_count;

    // entries that stay move down by two, arrivals follow them
    for (int entry = 0; entry < QueueDepth; entry++) begin
      queue_d[entry] = queue_q[entry];
      if (entry < kept) begin
        queue_d[entry] = queue_q[(entry+Heads)%QueueDepth];
      end else begin
        for (int arrival = 0; arrival < NumLanes; arrival++) begin
          if (entry == kept + arrival) begin
            queue_d[entry] = arrivals[arrival];
          end
        end
      end
    end
    occ_d = enable_i ? occ_t'(kept + accepted) : '0;
  end

  // The first two ACTs of the lanes are picked by priority, without the
  // arrival count, for the match of the next heads.
  logic        [NumLanes-1:0] lane_act;
  logic        [NumLanes-1:0] first_lane;
  logic        [NumLanes-1:0] second_lane;
  pd_hot_key_t                first_arrival;
  pd_hot_key_t                second_arrival;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_act[lane] = lanes_i[lane].valid && lanes_i[lane].cmd == CMD_ACT;
    end
    first_lane     = lane_act & (~lane_act + 1'b1);
    second_lane    = (lane_act & ~first_lane) & (~(lane_act & ~first_lane) + 1'b1);
    first_arrival  = '0;
    second_arrival = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (first_lane[lane]) begin
        first_arrival = '{
            rank: lanes_i[lane].rank,
            bg: lanes_i[lane].bg,
            bank: lanes_i[lane].bank,
            row: lanes_i[lane].addr[RowWidth-1:0]
        };
      end
      if (second_lane[lane]) begin
        second_arrival = '{
            rank: lanes_i[lane].rank,
            bg: lanes_i[lane].bg,
            bank: lanes_i[lane].bank,
            row: lanes_i[lane].addr[RowWidth-1:0]
        };
      end
    end
  end

  // refused ACTs, counted a clock later
  logic [2:0] drop_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_inc_q <= '0;
    end else begin
      drop_inc_q <= 3'(arrival_count - accepted);
    end
  end

  assign drop_inc_o = drop_inc_q;

  // counting table
  pd_hot_key_t [Entries-1:0] key_q;
  count_t      [Entries-1:0] count_q;
  mask_t                     live_q;
  count_t                    min_plus1_q;
  count_t                    min_plus2_q;
  mask_t                     min_mask_q;
  logic                      inexact_q;

  // Matches of the two heads, found a clock ahead against the table of the
  // previous clock and corrected there for the entries that it wrote.
  mask_t       [  Heads-1:0] head_hit_q;
  logic                      same_key_q;

  logic                      first_valid;
  logic                      second_valid;
  pd_hot_key_t               first_key;
  pd_hot_key_t               second_key;

  assign first_valid  = occ_q >= occ_t'(1);
  assign second_valid = occ_q >= occ_t'(2);
  assign first_key    = queue_q[0];
  assign second_key   = queue_q[1];

  // Counts at the minimum plus one and two, from registers. WINDOW is limited
  // so that no count can overflow.
  mask_t at_plus1;
  mask_t at_plus2;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      at_plus1[entry] = live_q[entry] && count_q[entry] == min_plus1_q;
      at_plus2[entry] = live_q[entry] && count_q[entry] == min_plus2_q;
    end
  end

  // Lowest and second-lowest entries of the minimum mask, and whether it
  // holds one or two entries, from a parallel prefix count over the mask
  mask_t prefix_one;
  mask_t prefix_two;
  mask_t prefix_three;

  always_comb begin
    mask_t one_next;
    mask_t two_next;
    mask_t three_next;
    prefix_one   = min_mask_q;
    prefix_two   = '0;
    prefix_three = '0;
    for (int span = 1; span < Entries; span = span * 2) begin
      one_next   = prefix_one;
      two_next   = prefix_two;
      three_next = prefix_three;
      for (int entry = span; entry < Entries; entry++) begin
        one_next[entry] = prefix_one[entry] | prefix_one[entry-span];
        two_next[entry] = prefix_two[entry] | prefix_two[entry-span] |
            (prefix_one[entry] & prefix_one[entry-span]);
        three_next[entry] = prefix_three[entry] | prefix_three[entry-span] |
            (prefix_two[entry] & prefix_one[entry-span]) |
            (prefix_one[entry] & prefix_two[entry-span]);
      end
      prefix_one   = one_next;
      prefix_two   = two_next;
      prefix_three = three_next;
    end
  end

  mask_t min_lowest;
  mask_t min_second;
  logic  min_single;
  logic  min_pair;

  assign min_lowest = min_mask_q & ~(prefix_one << 1);
  assign min_second = min_mask_q & (prefix_one << 1) & ~(prefix_two << 1);
  assign min_single = !prefix_two[Entries-1];
  assign min_pair   = prefix_two[Entries-1] && !prefix_three[Entries-1];

  // first ACT
  mask_t first_hit;
  logic  first_hits;
  mask_t first_entry;
  logic  first_from_min;
  logic  first_takes_lowest;
  mask_t min_mask_rest;
  logic  first_advance;

  assign first_hit          = head_hit_q[0];
  assign first_hits         = |first_hit;
  assign first_entry        = !first_valid ? '0 : first_hits ? first_hit : min_lowest;
  assign first_from_min     = first_valid && (!first_hits || |(first_hit & min_mask_q));
  assign first_takes_lowest = first_valid && (!first_hits || |(first_hit & min_lowest));
  assign min_mask_rest      = min_mask_q & ~first_entry;
  assign first_advance      = first_from_min && min_single;

  // second ACT, against the table that the first left
  mask_t second_hit;
  logic  second_hits;
  mask_t rest_lowest;
  mask_t advance_lowest;
  mask_t second_spare;
  mask_t second_entry;

  always_comb begin
    if (same_key_q) begin
      second_hit = first_entry;
    end else begin
      second_hit = head_hit_q[1] & (first_hits ? '1 : ~first_entry);
    end
  end

  // Both candidates for a new key are found from registers and chosen late,
  // so that the first ACT's minimum update stays off this path.
  assign second_hits    = |second_hit;
  assign rest_lowest    = first_takes_lowest ? min_second : min_lowest;
  assign advance_lowest = lowest(at_plus1 | min_lowest);
  assign second_spare   = first_advance ? advance_lowest : rest_lowest;
  assign second_entry   = !second_valid ? '0 : second_hits ? second_hit : second_spare;

  // entries that take a new key
  mask_t first_new;
  mask_t second_new;

  assign first_new  = first_hits ? '0 : first_entry;
  assign second_new = second_hits ? '0 : second_entry;

  // next table
  // Each entry's key and count are formed for both outcomes of the second
  // ACT, which arrives last, and chosen by it.
  pd_hot_key_t [Entries-1:0] key_d;
  count_t      [Entries-1:0] count_d;
  mask_t                     live_d;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      pd_hot_key_t key_alone;
      pd_hot_key_t key_second;
      count_t      count_alone;
      count_t      count_second;

      key_alone   = first_new[entry] ? first_key : key_q[entry];
      count_alone = count_q[entry];
      if (first_entry[entry]) begin
        count_alone = first_hits ? count_q[entry] + count_t'(1) : min_plus1_q;
      end

      if (!second_hits) begin
        key_second   = second_key;
        count_second = first_advance ? min_plus2_q : min_plus1_q;
      end else if (first_entry[entry]) begin
        key_second   = first_key;
        count_second = first_hits ? count_q[entry] + count_t'(2) : min_plus2_q;
      end else begin
        key_second   = key_q[entry];
        count_second = count_q[entry] + count_t'(1);
      end

      key_d[entry]   = second_entry[entry] ? key_second : key_alone;
      count_d[entry] = second_entry[entry] ? count_second : count_alone;
    end
    live_d = live_q | first_entry | second_entry;
  end

  // minimum and its mask
  // The second ACT empties the mask exactly when the mask after the first
  // holds one entry and the second ACT takes that one. A new key always
  // takes it, and a hit takes it when the hit entry lies in that mask.
  mask_t  min_mask_first;
  mask_t  min_mask_second_rest;
  logic   first_leaves_one;
  logic   second_hit_in_first;
  logic   second_advance;
  mask_t  reload;
  count_t min_plus1_d;
  count_t min_plus2_d;
  mask_t  min_mask_d;

  assign min_mask_first = first_advance ? (at_plus1 | first_entry) : min_mask_rest;
  assign min_mask_second_rest = min_mask_first & ~second_entry;
  assign first_leaves_one = first_advance ? at_plus1 == '0 :
                            (min_single && !first_from_min) || (min_pair && first_from_min);
  assign second_hit_in_first = first_advance ? |(second_hit & (at_plus1 | min_lowest)) :
                               |(second_hit & min_mask_rest);
  assign second_advance = second_valid && first_leaves_one && (!second_hits || second_hit_in_first);

  // The new minimum is one above the old. The first entry sits at that count
  // only if it left the old minimum and the minimum has not moved past it.
  assign reload = ((first_advance ? at_plus2 : at_plus1) & ~first_entry & ~second_entry) |
                  second_entry | (first_entry & {Entries{!first_advance && first_from_min}});
  assign min_mask_d = second_advance ? reload : min_mask_second_rest;

  always_comb begin
    min_plus1_d = min_plus1_q;
    min_plus2_d = min_plus2_q;
    if (first_advance && second_advance) begin
      min_plus1_d = min_plus2_q + count_t'(1);
      min_plus2_d = min_plus2_q + count_t'(2);
    end else if (first_advance || second_advance) begin
      min_plus1_d = min_plus2_q;
      min_plus2_d = min_plus2_q + count_t'(1);
    end
  end

  // next heads and their matches
  logic                    clear;
  pd_hot_key_t [Heads-1:0] next_key;
  mask_t       [Heads-1:0] next_hit;
  logic                    next_same_key;

  assign clear = close_i || !enable_i;

  // The queue moves by two whenever it holds three or more.
  always_comb begin
    next_key[0] = (occ_q >= occ_t'(3)) ? queue_q[2] : first_arrival;
    if (occ_q >= occ_t'(4)) begin
      next_key[1] = queue_q[3];
    end else if (occ_q == occ_t'(3)) begin
      next_key[1] = first_arrival;
    end else begin
      next_key[1] = second_arrival;
    end
  end

  assign next_same_key = next_key[0] == next_key[1];

  always_comb begin
    for (int head = 0; head < Heads; head++) begin
      automatic logic to_first = next_key[head] == first_key;
      automatic logic to_second = next_key[head] == second_key;
      for (int entry = 0; entry < Entries; entry++) begin
        if (second_new[entry]) begin
          next_hit[head][entry] = to_second;
        end else if (first_new[entry]) begin
          next_hit[head][entry] = to_first;
        end else begin
          next_hit[head][entry] = live_q[entry] && key_q[entry] == next_key[head];
        end
      end
      if (clear) begin
        next_hit[head] = '0;
      end
    end
  end

  // closed table
  // The closed table is copied from the counting registers in the clock after
  // a dumped close, which keeps the copy off the update path. The counting
  // table keeps its keys and counts through the clear, and the entries in use
  // are held until the copy.
  pd_hot_key_t [Entries-1:0] closed_key_q;
  count_t      [Entries-1:0] closed_count_q;
  logic                      closed_inexact_q;
  mask_t                     closing_live_q;
  logic                      copy_q;
  logic                      refused;

  assign refused = arrival_count != accepted;

  always_ff @(posedge clk_i) begin
    queue_q    <= queue_d;
    key_q      <= key_d;
    count_q    <= count_d;
    head_hit_q <= next_hit;
    same_key_q <= next_same_key;
    if (close_i && dump_i) begin
      closing_live_q <= live_d;
    end
    if (copy_q) begin
      closed_key_q <= key_q;
      for (int entry = 0; entry < Entries; entry++) begin
        closed_count_q[entry] <= closing_live_q[entry] ? count_q[entry] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q            <= '0;
      live_q           <= '0;
      min_plus1_q      <= count_t'(1);
      min_plus2_q      <= count_t'(2);
      min_mask_q       <= '1;
      inexact_q        <= 1'b0;
      closed_inexact_q <= 1'b0;
      copy_q           <= 1'b0;
    end else begin
      occ_q  <= occ_d;
      copy_q <= close_i && dump_i;
      if (close_i && dump_i) begin
        closed_inexact_q <= inexact_q || refused;
      end
      if (clear) begin
        live_q      <= '0;
        min_plus1_q <= count_t'(1);
        min_plus2_q <= count_t'(2);
        min_mask_q  <= '1;
        inexact_q   <= 1'b0;
      end else begin
        live_q      <= live_d;
        min_plus1_q <= min_plus1_d;
        min_plus2_q <= min_plus2_d;
        min_mask_q  <= min_mask_d;
        inexact_q   <= inexact_q || refused;
      end
    end
  end

  assign read_key_o       = closed_key_q[read_index_i];
  assign read_count_o     = closed_count_q[read_index_i];
  assign closed_inexact_o = closed_inexact_q;

`ifndef SYNTHESIS
  // free entries hold count 0 in the minimum's bookkeeping
  count_t               min_q;
  logic   [Entries-1:0] at_min;
  mask_t  [  Heads-1:0] table_hit;

  assign min_q = min_plus1_q - count_t'(1);

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      at_min[entry] = (live_q[entry] ? count_q[entry] : '0) == min_q;
      for (int head = 0; head < Heads; head++) begin
        table_hit[head][entry] = live_q[entry] && key_q[entry] == queue_q[head];
      end
    end
  end

  ap_min_mask_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) min_mask_q == at_min);

  ap_min_plus :
  assert property (@(posedge clk_i) disable iff (!rst_ni) min_plus2_q == min_plus1_q + count_t'(1));

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    ap_min_is_least :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q[entry] |-> count_q[entry] >= min_q && count_q[entry] != '0);
  end

  ap_next_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    occ_d >= occ_t'(1) |-> next_key[0] == queue_d[0]);

  ap_next_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    occ_d >= occ_t'(2) |-> next_key[1] == queue_d[1]);

  ap_second_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    second_advance == (second_valid && min_mask_second_rest == '0));

  ap_first_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_advance == (first_valid && min_mask_rest == '0));

  ap_second_spare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    second_valid && !second_hits |-> second_spare == lowest(
      min_mask_first
  ));

  ap_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(occ_q) <= QueueDepth);

  ap_first_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_valid |-> head_hit_q[0] == table_hit[0]);

  ap_second_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    second_valid |-> head_hit_q[1] == table_hit[1] && same_key_q == (first_key == second_key));

  ap_keys_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      head_hit_q[0]
  ) && $onehot0(
      head_hit_q[1]
  ));

  ap_one_entry_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      first_entry
  ) && $onehot0(
      second_entry
  ));
`endif

endmodule
