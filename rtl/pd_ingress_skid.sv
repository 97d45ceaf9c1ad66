module pd_ingress_skid #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg,
  parameter type slot_t = pd_pkg::pd_slot_t,
  parameter int unsigned TagWidth = 8
) (
  input  logic                                                         clk_i,
  input  logic                                                         rst_ni,
  input  slot_t             [pd_pkg::PhasesPerClock-1:0]               tap_i,
  input  pd_pkg::pd_itime_t                                            clock_itime_i,
  input  pd_pkg::pd_ts_t    [pd_pkg::PhasesPerClock-1:0]               phase_ts_i,
  input  pd_pkg::pd_itime_t                                            next_itime_i,
  output logic                                                         hold_valid_o,
  output logic              [              TagWidth-1:0]               hold_tag_o,
  input  logic              [          Cfg.NumSubch-1:0]               hold_valid_i,
  input  logic              [          Cfg.NumSubch-1:0][TagWidth-1:0] hold_tag_i,
  output pd_pkg::pd_lanes_t                                            lanes_o,
  output pd_pkg::pd_drop_t                                             drop_o,
  output pd_pkg::pd_itime_t                                            released_o
);

  import pd_pkg::*;

  localparam int unsigned Phases = PhasesPerClock;
  localparam int unsigned PhaseBits = $clog2(Phases);
  localparam int unsigned Depth = Cfg.SkidDepth;
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned ArrivalCountWidth = $clog2(Phases + 1);
  // the ring is cut into one way per phase, so the arrivals of a clock and the
  // six head positions each fall in distinct ways
  localparam int unsigned Ways = Phases;
  localparam int unsigned Rows = Depth / Ways;
  localparam int unsigned RowIndexWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned Heads = NumLanes + 1;
  localparam int unsigned TsWidth = Cfg.TsWidth;

  typedef struct packed {
    logic [4:0] cmd;
    logic       ap;
    pd_rank_t   rank;
    pd_bg_t     bg;
    pd_bank_t   bank;
    pd_addr_t   addr;
  } command_t;

  typedef struct packed {
    command_t  command;
    pd_phase_t phase;
  } arrival_t;

  typedef struct packed {
    command_t           command;
    pd_itime_t          itime;
    logic [TsWidth-1:0] ts;
  } entry_t;

  typedef logic [TagWidth-1:0] tag_t;

  function automatic logic tag_not_after(tag_t tag, tag_t limit);
    tag_t distance;
    distance = limit - tag;
    return !distance[TagWidth-1];
  endfunction

  function automatic tag_t tag_of(pd_itime_t itime);
    return tag_t'(itime >> PhaseBits);
  endfunction

  // tap register, with the place of each slot among the occupied ones and
  // their count taken ahead of it, so that neither the compaction nor the
  // head positions of the next clock wait for a running sum
  logic     [           Phases-1:0]                        tap_valid_q;
  logic     [           Phases-1:0][ArrivalCountWidth-1:0] slot_rank_q;
  logic     [ArrivalCountWidth-1:0]                        tap_count_q;
  command_t [           Phases-1:0]                        tap_command_q;
  logic     [           Phases-1:0][ArrivalCountWidth-1:0] slot_rank_d;
  logic     [ArrivalCountWidth-1:0]                        tap_count_d;

  always_comb begin
    tap_count_d = '0;
    for (int phase = 0; phase < Phases; phase++) begin
      slot_rank_d[phase] = tap_count_d;
      tap_count_d        = tap_count_d + ArrivalCountWidth'(tap_i[phase].valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q <= '0;
      slot_rank_q <= '0;
      tap_count_q <= '0;
    end else begin
      for (int phase = 0; phase < Phases; phase++) begin
        tap_valid_q[phase] <= tap_i[phase].valid;
      end
      slot_rank_q <= slot_rank_d;
      tap_count_q <= tap_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int phase = 0; phase < Phases; phase++) begin
      tap_command_q[phase].cmd  <= tap_i[phase].cmd;
      tap_command_q[phase].ap   <= tap_i[phase].ap;
      tap_command_q[phase].rank <= tap_i[phase].rank;
      tap_command_q[phase].bg   <= tap_i[phase].bg;
      tap_command_q[phase].bank <= tap_i[phase].bank;
      tap_command_q[phase].addr <= tap_i[phase].addr;
    end
  end

  // compact occupied slots in phase order
  arrival_t [           Phases-1:0] arrival_d;
  logic     [ArrivalCountWidth-1:0] arrival_count_d;

  assign arrival_count_d = tap_count_q;

  always_comb begin
    arrival_d = '0;
    for (int index = 0; index < Phases; index++) begin
      for (int phase = index; phase < Phases; phase++) begin
        if (tap_valid_q[phase] && slot_rank_q[phase] == ArrivalCountWidth'(index)) begin
          arrival_d[index].command = tap_command_q[phase];
          arrival_d[index].phase   = pd_phase_t'(phase);
        end
      end
    end
  end

  arrival_t [           Phases-1:0] arrival_q;
  logic     [ArrivalCountWidth-1:0] arrival_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_count_q <= '0;
    end else begin
      arrival_count_q <= arrival_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    arrival_q <= arrival_d;
  end

  // arrivals with their times
  entry_t [Phases-1:0] arrival_entry;
  tag_t                clock_tag;

  assign clock_tag = tag_of(clock_itime_i);

  always_comb begin
    for (int index = 0; index < Phases; index++) begin
      arrival_entry[index].command = arrival_q[index].command;
      arrival_entry[index].itime = {clock_itime_i[ITimeWidth-1:PhaseBits], arrival_q[index].phase};
      arrival_entry[index].ts = phase_ts_i[arrival_q[index].phase][TsWidth-1:0];
    end
  end

  // ring state
  entry_t [            Depth-1:0] ring_q;
  logic   [         PtrWidth-1:0] read_ptr_q;
  logic   [         PtrWidth-1:0] write_ptr_q;
  logic   [       CountWidth-1:0] count_q;

  // arrivals that fit, counted against the occupancy at the start of the clock
  logic   [       CountWidth-1:0] room;
  logic   [ArrivalCountWidth-1:0] kept;

  assign room = CountWidth'(Depth) - count_q;
  assign kept = (CountWidth'(arrival_count_q) > room) ? ArrivalCountWidth'(room) : arrival_count_q;

  // head positions: the ring from the read pointer, then the arrivals
  logic   [RowIndexWidth-1:0] way_row;
  entry_t [         Ways-1:0] way_entry;
  entry_t [        Heads-1:0] head_entry;
  logic   [     CountWidth:0] filled;

  assign way_row = read_ptr_q[PtrWidth-1-:RowIndexWidth];
  assign filled  = (CountWidth + 1)'(count_q) + (CountWidth + 1)'(kept);

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      if (PhaseBits'(way) >= read_ptr_q[PhaseBits-1:0]) begin
        way_entry[way] = ring_q[{way_row, PhaseBits'(way)}];
      end else begin
        way_entry[way] = ring_q[{way_row+1'b1, PhaseBits'(way)}];
      end
    end
    for (int head = 0; head < Heads; head++) begin
      if (CountWidth'(head) < count_q) begin
        head_entry[head] = way_entry[read_ptr_q[PhaseBits-1:0]+PhaseBits'(head)];
      end else begin
        head_entry[head] = arrival_entry[PhaseBits'(CountWidth'(head)-count_q)];
      end
    end
  end

  // The tags and presence of the head positions are registered, computed a
  // clock ahead, so that the release decision across subchannels starts at
  // flops instead of behind the ring read.
  logic [Heads-1:0] head_exists_q;
  tag_t [Heads-1:0] head_tag_q;

  assign hold_valid_o = head_exists_q[NumLanes];
  assign hold_tag_o   = head_tag_q[NumLanes];

  // release in step with every subchannel that holds a record
  logic [NumLanes-1:0] release_lane;
  logic [  NumLanes:0] release_exact;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      release_lane[lane] = head_exists_q[lane];
      if (lane > 0) begin
        release_lane[lane] &= release_lane[lane-1];
      end
      for (int subch = 0; subch < Cfg.NumSubch; subch++) begin
        if (hold_valid_i[subch] && !tag_not_after(head_tag_q[lane], hold_tag_i[subch])) begin
          release_lane[lane] = 1'b0;
        end
      end
    end
    // one-hot count of released lanes, which are always the first ones
    for (int count = 0; count <= NumLanes; count++) begin
      release_exact[count] = (count == 0 || release_lane[count-1])
          && (count == NumLanes || !release_lane[count]);
    end
  end

  // Everything that depends on the number released is prepared for each
  // possible number and then selected, to keep arithmetic off that path.
  localparam int unsigned Reach = NumLanes + Heads;

  tag_t                                  next_tag;
  tag_t [     Reach-1:0]                 reach_tag;
  logic [  CountWidth:0]                 offered;
  logic [    NumLanes:0][CountWidth-1:0] count_next;
  logic [    NumLanes:0][  PtrWidth-1:0] read_ptr_next;
  logic [    NumLanes:0][     Heads-1:0] exists_next;
  logic [CountWidth-1:0]                 count_d;
  logic [  PtrWidth-1:0]                 read_ptr_d;
  logic [     Heads-1:0]                 head_exists_d;
  tag_t [     Heads-1:0]                 head_tag_d;

  // The next arrivals need no cut to the room here, because the head
  // positions lie far below the depth.
  assign next_tag = tag_of(next_itime_i);
  assign offered  = filled + (CountWidth + 1)'(arrival_count_d);

  always_comb begin
    for (int position = 0; position < Reach; position++) begin
      if ((CountWidth + 1)'(position) < (CountWidth + 1)'(count_q)) begin
        reach_tag[position] = tag_of(ring_q[read_ptr_q+PtrWidth'(position)].itime);
      end else if ((CountWidth + 1)'(position) < filled) begin
        reach_tag[position] = clock_tag;
      end else begin
        reach_tag[position] = next_tag;
      end
    end
    for (int count = 0; count <= NumLanes; count++) begin
      count_next[count]    = CountWidth'(filled - (CountWidth + 1)'(count));
      read_ptr_next[count] = read_ptr_q + PtrWidth'(count);
      for (int head = 0; head < Heads; head++) begin
        exists_next[count][head] = (CountWidth + 1)'(head + count) < offered;
      end
    end
    count_d       = '0;
    read_ptr_d    = '0;
    head_exists_d = '0;
    head_tag_d    = '0;
    for (int count = 0; count <= NumLanes; count++) begin
      if (release_exact[count]) begin
        count_d       |= count_next[count];
        read_ptr_d    |= read_ptr_next[count];
        head_exists_d |= exists_next[count];
        for (int head = 0; head < Heads; head++) begin
          head_tag_d[head] |= reach_tag[count+head];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_exists_q <= '0;
      head_tag_q    <= '0;
    end else begin
      head_exists_q <= head_exists_d;
      head_tag_q    <= head_tag_d;
    end
  end

  // ring write, arrival i to entry write_ptr + i
  entry_t [ Ways-1:0] way_write;
  logic   [Depth-1:0] ring_write;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      way_write[way] = arrival_entry[PhaseBits'(way)-write_ptr_q[PhaseBits-1:0]];
    end
    for (int entry = 0; entry < Depth; entry++) begin
      ring_write[entry] = (PtrWidth'(entry) - write_ptr_q) < PtrWidth'(kept);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Depth; entry++) begin
      if (ring_write[entry]) begin
        ring_q[entry] <= way_write[entry%Ways];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      read_ptr_q  <= read_ptr_d;
      write_ptr_q <= write_ptr_q + PtrWidth'(kept);
      count_q     <= count_d;
    end
  end

  // lanes
  pd_lanes_t lanes_d;

  always_comb begin
    lanes_d = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (release_lane[lane]) begin
        lanes_d[lane].valid = 1'b1;
        lanes_d[lane].cmd   = pd_cmd_e'(head_entry[lane].command.cmd);
        lanes_d[lane].ap    = head_entry[lane].command.ap;
        lanes_d[lane].rank  = head_entry[lane].command.rank;
        lanes_d[lane].bg    = head_entry[lane].command.bg;
        lanes_d[lane].bank  = head_entry[lane].command.bank;
        lanes_d[lane].addr  = head_entry[lane].command.addr;
        lanes_d[lane].itime = head_entry[lane].itime;
        lanes_d[lane].ts    = pd_ts_t'(head_entry[lane].ts);
      end
    end
  end

  // drops, the arrivals past the room
  pd_drop_t drop_d;

  always_comb begin
    drop_d       = '0;
    drop_d.valid = arrival_count_q > kept;
    drop_d.count = arrival_count_q - kept;
    for (int index = 0; index < Phases; index++) begin
      if (ArrivalCountWidth'(index) >= kept && ArrivalCountWidth'(index) < arrival_count_q) begin
        if (!drop_d.ranks[arrival_entry[index].command.rank]) begin
          drop_d.first_phase[arrival_entry[index].command.rank] = arrival_q[index].phase;
        end
        drop_d.ranks[arrival_entry[index].command.rank] = 1'b1;
      end
    end
    drop_d.first_itime = arrival_entry[PhaseBits'(kept)].itime;
    drop_d.first_ts    = pd_ts_t'(arrival_entry[PhaseBits'(kept)].ts);
    drop_d.last_itime  = arrival_entry[PhaseBits'(arrival_count_q-1'b1)].itime;
    drop_d.last_ts     = pd_ts_t'(arrival_entry[PhaseBits'(arrival_count_q-1'b1)].ts);
    if (!drop_d.valid) begin
      drop_d = '0;
    end
  end

  // released bound, the oldest record left or the next tap clock
  pd_itime_t released_d;

  always_comb begin
    released_d = next_itime_i;
    for (int head = 0; head < Heads; head++) begin
      if (release_exact[head] && head_exists_q[head]) begin
        released_d = head_entry[head].itime;
      end
    end
  end

  // output registers
  pd_lanes_t lanes_q;
  pd_drop_t  drop_q;
  pd_itime_t released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q    <= '0;
      drop_q     <= '0;
      released_q <= '0;
    end else begin
      lanes_q    <= lanes_d;
      drop_q     <= drop_d;
      released_q <= released_d;
    end
  end

  assign lanes_o    = lanes_q;
  assign drop_o     = drop_q;
  assign released_o = released_q;

`ifndef SYNTHESIS
  initial begin
    assert (Depth % Ways == 0 && (Depth & (Depth - 1)) == 0 && Depth >= 2 * Ways);
    assert (Heads <= Ways);
    assert (Heads < Depth);
  end

  ap_tap_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tap_count_q == ArrivalCountWidth'($countones(tap_valid_q)));

  for (genvar phase = 1; phase < Phases; phase++) begin : g_rank_checks
    ap_slot_rank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_rank_q[phase] == slot_rank_q[phase-1] + ArrivalCountWidth'(tap_valid_q[phase-1]));
  end

  ap_release_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(release_exact));

  ap_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));

  ap_pointers_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_ptr_q == read_ptr_q + PtrWidth'(count_q));

  ap_no_drop_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) + 32'(arrival_count_q) <= Depth |-> kept == arrival_count_q);

  ap_drop_only_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kept != arrival_count_q |-> 32'(count_q) + 32'(kept) == Depth);

  ap_oldest_tag_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q != 0 |-> (clock_tag - head_tag_q[0]) < tag_t'(1 << (TagWidth - 1)));

  for (genvar head = 0; head < Heads; head++) begin : g_head_checks
    ap_head_exists_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_exists_q[head] == ((CountWidth + 1)'(head) < filled));

    ap_head_tag_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_exists_q[head] |-> head_tag_q[head] == tag_of(head_entry[head].itime));
  end

  ap_released_monotone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> released_q >= $past(released_q));

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_checks
    ap_lane_after_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_d[lane].valid |-> lanes_d[lane].itime >= released_q);

    ap_lane_before_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_q[lane].valid |-> lanes_q[lane].itime < released_q);

    if (lane > 0) begin : g_order
      ap_lanes_packed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        lanes_q[lane].valid |-> lanes_q[lane-1].valid);

      ap_lanes_in_time_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        lanes_q[lane].valid |-> lanes_q[lane].itime > lanes_q[lane-1].itime);
    end
  end

  // the checker rebuilds each rank's first drop from its phase and first_itime
  ap_drop_one_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_q.valid |-> drop_q.first_itime[ITimeWidth-1:PhaseBits] == drop_q.last_itime[ITimeWidth-1:PhaseBits]);

  for (genvar rank = 0; rank < MaxRanks; rank++) begin : g_drop_rank_checks
    ap_drop_phase_in_span :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_q.ranks[rank] |-> drop_q.first_phase[rank] >= pd_phase_t'(drop_q.first_itime) &&
        drop_q.first_phase[rank] <= pd_phase_t'(drop_q.last_itime));
  end
`endif

endmodule
