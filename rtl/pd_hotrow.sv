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

    taken = (int'(occ_q) >= 2) ? 2 : int'(occ_q);
    accepted = (arrival_count > QueueDepth - int'(occ_q)) ? QueueDepth - int'(occ_q) : arrival_count;

    queue_d = queue_q;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (entry + taken < QueueDepth) begin
        queue_d[entry] = queue_q[entry+taken];
      end
    end
    for (int arrival = 0; arrival < NumLanes; arrival++) begin
      if (arrival < accepted) begin
        queue_d[int'(occ_q)-taken+arrival] = arrivals[arrival];
      end
    end
    occ_d = enable_i ? occ_t'(int'(occ_q) - taken + accepted) : '0;
  end

  assign drop_inc_o = 3'(arrival_count - accepted);

  // counting table
  pd_hot_key_t [Entries-1:0] key_q;
  count_t      [Entries-1:0] count_q;
  mask_t                     live_q;
  count_t                    min_q;
  mask_t                     min_mask_q;
  logic                      inexact_q;

  logic                      first_valid;
  logic                      second_valid;
  pd_hot_key_t               first_key;
  pd_hot_key_t               second_key;

  assign first_valid  = occ_q >= occ_t'(1);
  assign second_valid = occ_q >= occ_t'(2);
  assign first_key    = queue_q[0];
  assign second_key   = queue_q[1];

  // Every candidate count comes from the registers. WINDOW is limited so
  // that no count can overflow.
  count_t min_plus1;
  count_t min_plus2;
  mask_t  first_hit;
  mask_t  second_hit_before;
  mask_t  at_plus1;
  mask_t  at_plus2;

  assign min_plus1 = min_q + count_t'(1);
  assign min_plus2 = min_q + count_t'(2);

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      first_hit[entry]         = live_q[entry] && key_q[entry] == first_key;
      second_hit_before[entry] = live_q[entry] && key_q[entry] == second_key;
      at_plus1[entry]          = live_q[entry] && count_q[entry] == min_plus1;
      at_plus2[entry]          = live_q[entry] && count_q[entry] == min_plus2;
    end
  end

  // first ACT
  logic  first_hits;
  mask_t first_entry;
  logic  first_from_min;
  mask_t min_mask_rest;
  logic  first_advance;
  mask_t min_mask_first;

  assign first_hits     = |first_hit;
  assign first_entry    = !first_valid ? '0 : first_hits ? first_hit : lowest(min_mask_q);
  assign first_from_min = |(first_entry & min_mask_q);
  assign min_mask_rest  = min_mask_q & ~first_entry;
  assign first_advance  = first_valid && min_mask_rest == '0;
  assign min_mask_first = first_advance ? (at_plus1 | first_entry) : min_mask_rest;

  // second ACT, against the table that the first left
  logic  same_key;
  mask_t second_hit;
  logic  second_hits;
  mask_t second_entry;
  mask_t min_mask_second_rest;
  logic  second_advance;
  mask_t reload;
  mask_t min_mask_second;

  assign same_key = first_key == second_key;

  always_comb begin
    if (same_key) begin
      second_hit = first_entry;
    end else begin
      second_hit = second_hit_before & (first_hits ? '1 : ~first_entry);
    end
  end

  assign second_hits = |second_hit;
  assign second_entry = !second_valid ? '0 : second_hits ? second_hit : lowest(min_mask_first);
  assign min_mask_second_rest = min_mask_first & ~second_entry;
  assign second_advance = second_valid && min_mask_second_rest == '0;

  // The new minimum is one above the old. The first entry sits at that count
  // only if it left the old minimum and the minimum has not moved past it.
  assign reload = ((first_advance ? at_plus2 : at_plus1) & ~first_entry & ~second_entry) |
                  second_entry | (first_entry & {Entries{!first_advance && first_from_min}});
  assign min_mask_second = second_advance ? reload : min_mask_second_rest;

  // next table
  pd_hot_key_t [Entries-1:0] key_d;
  count_t      [Entries-1:0] count_d;
  mask_t                     live_d;
  count_t                    min_d;
  mask_t                     min_mask_d;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      automatic logic by_first = first_entry[entry];
      automatic logic by_second = second_entry[entry];
      automatic logic first_new = by_first && !first_hits;
      automatic logic second_new = by_second && !second_hits;

      key_d[entry]   = key_q[entry];
      count_d[entry] = count_q[entry];
      if (second_new) begin
        key_d[entry]   = second_key;
        count_d[entry] = first_advance ? min_plus2 : min_plus1;
      end else if (by_first && by_second) begin
        key_d[entry]   = first_key;
        count_d[entry] = first_new ? min_plus2 : count_q[entry] + count_t'(2);
      end else if (first_new) begin
        key_d[entry]   = first_key;
        count_d[entry] = min_plus1;
      end else if (by_first || by_second) begin
        count_d[entry] = count_q[entry] + count_t'(1);
      end
    end

    live_d = live_q | first_entry | second_entry;
    min_d      = second_advance ? (first_advance ? min_plus2 : min_plus1) :
                 first_advance ? min_plus1 : min_q;
    min_mask_d = min_mask_second;
  end

  // closed table
  pd_hot_key_t [Entries-1:0] closed_key_q;
  count_t      [Entries-1:0] closed_count_q;
  logic                      closed_inexact_q;
  logic                      clear;
  logic                      refused;

  assign clear   = close_i || !enable_i;
  assign refused = arrival_count != accepted;

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
    key_q   <= key_d;
    count_q <= count_d;
    if (close_i && dump_i) begin
      closed_key_q <= key_d;
      for (int entry = 0; entry < Entries; entry++) begin
        closed_count_q[entry] <= live_d[entry] ? count_d[entry] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q            <= '0;
      live_q           <= '0;
      min_q            <= '0;
      min_mask_q       <= '1;
      inexact_q        <= 1'b0;
      closed_inexact_q <= 1'b0;
    end else begin
      occ_q <= occ_d;
      if (close_i && dump_i) begin
        closed_inexact_q <= inexact_q || refused;
      end
      if (clear) begin
        live_q     <= '0;
        min_q      <= '0;
        min_mask_q <= '1;
        inexact_q  <= 1'b0;
      end else begin
        live_q     <= live_d;
        min_q      <= min_d;
        min_mask_q <= min_mask_d;
        inexact_q  <= inexact_q || refused;
      end
    end
  end

  assign read_key_o       = closed_key_q[read_index_i];
  assign read_count_o     = closed_count_q[read_index_i];
  assign closed_inexact_o = closed_inexact_q;

`ifndef SYNTHESIS
  // free entries hold count 0 in the minimum's bookkeeping
  logic [Entries-1:0] at_min;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      at_min[entry] = (live_q[entry] ? count_q[entry] : '0) == min_q;
    end
  end

  ap_min_mask_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) min_mask_q == at_min);

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    ap_min_is_least :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q[entry] |-> count_q[entry] >= min_q && count_q[entry] != '0);
  end

  ap_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(occ_q) <= QueueDepth);

  ap_keys_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      first_hit
  ) && $onehot0(
      second_hit_before
  ));

  ap_one_entry_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      first_entry
  ) && $onehot0(
      second_entry
  ));
`endif

endmodule
