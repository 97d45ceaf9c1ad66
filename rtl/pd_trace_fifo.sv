module pd_trace_fifo #(
  parameter pd_pkg::pd_cfg_t Cfg   = pd_pkg::PdDefaultCfg,
  parameter int unsigned     Subch = 0
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   capture_i,
  input  pd_pkg::pd_itime_t                      start_i,
  input  logic                                   codec_i,
  input  pd_pkg::pd_lanes_t                      lanes_i,
  input  pd_pkg::pd_drop_t                       drop_i,
  input  pd_pkg::pd_itime_t                      released_i,
  input  logic                                   load_i,
  input  pd_pkg::pd_itime_t                      load_itime_i,
  output pd_pkg::pd_rec_t   [pd_pkg::NumLanes:0] cmd_recs_o,
  output logic              [pd_pkg::NumLanes:0] cmd_marks_o,
  output pd_pkg::pd_itime_t                      cmd_bound_o,
  input  logic              [               2:0] cmd_credit_i,
  input  logic                                   cmd_ready_i,
  output pd_pkg::pd_rec_t                        skid_rec_o,
  output pd_pkg::pd_itime_t                      skid_bound_o,
  input  logic                                   skid_credit_i,
  output logic              [               7:0] drop_inc_o,
  output logic                                   gap_event_o
);

  import pd_pkg::*;

  localparam int unsigned Depth = Cfg.TraceFifoDepth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned Records = NumLanes + 1;
  localparam int unsigned RecordIndexWidth = $clog2(Records + 1);
  localparam int unsigned GapBytes = 16;
  localparam int unsigned CmdCredits = 2 * CmdSendMax;
  localparam int unsigned SkidCredits = 3;

  typedef struct packed {
    logic                  valid;
    pd_itime_t             itime;
    pd_ts_t                ts;
    logic [GapBytes*8-1:0] data;
  } gap_slot_t;

  typedef logic [NumLanes-1:0] marks_t;

  // marks: the lanes that must carry an absolute time
  typedef struct packed {
    gap_slot_t gap;
    marks_t    marks;
    pd_lanes_t lanes;
  } bundle_t;

  // A stored bundle fills whole 32-bit words, so that simulators copy it word
  // by word. The spare bits are constant and synthesis removes them.
  localparam int unsigned SpareWidth = 32 - $bits(bundle_t) % 32;

  typedef struct packed {
    logic [SpareWidth-1:0] spare;
    bundle_t               bundle;
  } stored_t;

  typedef logic [RecordIndexWidth-1:0] record_index_t;

  // input stage
  logic                       capture_q;
  logic      [  NumLanes-1:0] lane_valid_q;
  pd_lanes_t                  lanes_q;
  logic                       drop_valid_q;
  logic      [           3:0] drop_count_q;
  pd_itime_t                  drop_first_itime_q;
  pd_ts_t                     drop_first_ts_q;
  logic      [RawTsWidth-1:0] drop_last_ts_q;
  pd_itime_t                  released_q;
  logic                       load_valid_q;
  pd_itime_t                  load_itime_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q    <= 1'b0;
      lane_valid_q <= '0;
      drop_valid_q <= 1'b0;
      released_q   <= '0;
      load_valid_q <= 1'b0;
    end else begin
      capture_q <= capture_i;
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_valid_q[lane] <= lanes_i[lane].valid;
      end
      drop_valid_q <= drop_i.valid;
      released_q   <= released_i;
      load_valid_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lanes_q            <= lanes_i;
    load_itime_q       <= load_itime_i;
    drop_count_q       <= drop_i.count;
    drop_first_itime_q <= drop_i.first_itime;
    drop_first_ts_q    <= drop_i.first_ts;
    drop_last_ts_q     <= drop_i.last_ts[RawTsWidth-1:0];
  end

  // arriving lanes
  pd_lanes_t                      arrived;
  logic                           has_lanes;
  record_index_t                  lane_count;
  logic          [RawTsWidth-1:0] last_lane_ts;

  always_comb begin
    arrived      = lanes_q;
    lane_count   = '0;
    last_lane_ts = lanes_q[0].ts[RawTsWidth-1:0];
    for (int lane = 0; lane < NumLanes; lane++) begin
      arrived[lane].valid = lane_valid_q[lane] && capture_q;
      if (arrived[lane].valid) begin
        lane_count   = record_index_t'(lane + 1);
        last_lane_ts = lanes_q[lane].ts[RawTsWidth-1:0];
      end
    end
  end

  assign has_lanes = arrived[0].valid;

  // trace FIFO losses
  logic      trace_gap_pending;
  logic      trace_gap_split;
  logic      trace_gap_take;
  logic      trace_lost;
  pd_itime_t trace_gap_first;
  pd_rec_t   trace_gap_rec;

  pd_gap_tracker #(
    .Source  (GAP_TRACE),
    .Subch   (Subch),
    .AddWidth(RecordIndexWidth)
  ) u_trace_gap (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (!capture_q),
    .add_i            (trace_lost),
    .add_count_i      (lane_count),
    .add_first_itime_i(lanes_q[0].itime),
    .add_first_ts_i   (lanes_q[0].ts),
    .add_last_ts_i    (last_lane_ts),
    .take_i           (trace_gap_take),
    .pending_o        (trace_gap_pending),
    .split_o          (trace_gap_split),
    .first_itime_o    (trace_gap_first),
    .rec_o            (trace_gap_rec)
  );

  // skid-buffer losses, a merger source of their own
  logic      skid_gap_pending;
  logic      skid_gap_split;
  logic      skid_gap_add;
  logic      skid_take;
  pd_itime_t skid_gap_first;
  pd_rec_t   skid_gap_rec;

  assign skid_gap_add = capture_q && drop_valid_q;

  pd_gap_tracker #(
    .Source  (GAP_SKID),
    .Subch   (Subch),
    .AddWidth(4)
  ) u_skid_gap (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (!capture_q),
    .add_i            (skid_gap_add),
    .add_count_i      (drop_count_q),
    .add_first_itime_i(drop_first_itime_q),
    .add_first_ts_i   (drop_first_ts_q),
    .add_last_ts_i    (drop_last_ts_q),
    .take_i           (skid_take),
    .pending_o        (skid_gap_pending),
    .split_o          (skid_gap_split),
    .first_itime_o    (skid_gap_first),
    .rec_o            (skid_gap_rec)
  );

  // Skid gap starts. The first command after the start of every skid gap
  // record in time order is marked, and the codec gives it an absolute time.
  // A later command never arrives in the clock of its drop, so a start only
  // marks lanes of later clocks. Starts wait in time order until a later
  // lane arrives.
  localparam int unsigned MarkSlots = 16;

  logic                          skid_start;
  logic      [    MarkSlots-1:0] mark_valid_q;
  pd_itime_t [    MarkSlots-1:0] mark_itime_q;
  logic      [    MarkSlots-1:0] mark_passed;
  logic      [    MarkSlots:0]   mark_shift;
  logic      [    MarkSlots-1:0] mark_valid_next;
  pd_itime_t [    MarkSlots-1:0] mark_itime_next;
  marks_t                        skid_marks;
  marks_t                        arrived_marks;

  assign skid_start = skid_gap_add && !(skid_take ? skid_gap_split : skid_gap_pending);

  // A start passed by lane k lies between lane k - 1 and lane k. A kept lane
  // never has a dropped lane's time, so the lane before is at or below it.
  logic [MarkSlots-1:0][NumLanes-1:0] mark_above;

  always_comb begin
    skid_marks  = '0;
    mark_passed = '0;
    for (int slot = 0; slot < MarkSlots; slot++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        mark_above[slot][lane] = arrived[lane].valid && lanes_q[lane].itime > mark_itime_q[slot];
        if (mark_valid_q[slot] && mark_above[slot][lane]) begin
          mark_passed[slot] = 1'b1;
          if (lane == 0 || !mark_above[slot][lane-1]) begin
            skid_marks[lane] = 1'b1;
          end
        end
      end
    end
  end

  // Passed starts leave from the front, and a new start joins at the back.
  // The starts are in time order, so the passed ones are the first few, and
  // the shift is picked one-hot from where they end rather than counted.
  always_comb begin
    for (int shift = 0; shift <= MarkSlots; shift++) begin
      mark_shift[shift] = (shift == 0 || mark_passed[(shift+MarkSlots-1)%MarkSlots]) &&
          (shift == MarkSlots || !mark_passed[shift%MarkSlots]);
    end
    mark_valid_next = '0;
    mark_itime_next = '0;
    for (int slot = 0; slot < MarkSlots; slot++) begin
      for (int shift = 0; slot + shift < MarkSlots; shift++) begin
        mark_valid_next[slot] |= mark_shift[shift] && mark_valid_q[slot+shift];
        mark_itime_next[slot] |= {ITimeWidth{mark_shift[shift]}} & mark_itime_q[slot+shift];
      end
    end
    if (skid_start) begin
      for (int slot = MarkSlots - 1; slot >= 0; slot--) begin
        if (!mark_valid_next[slot]) begin
          mark_itime_next[slot] = drop_first_itime_q;
        end
      end
      mark_valid_next = {mark_valid_next[MarkSlots-2:0], 1'b1} | mark_valid_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= '0;
    end else if (!capture_q) begin
      mark_valid_q <= '0;
    end else begin
      mark_valid_q <= mark_valid_next;
    end
  end

  always_ff @(posedge clk_i) begin
    mark_itime_q <= mark_itime_next;
  end

  // Time loads. A command is marked when a load lies after the lane before
  // it and at or before its own time, because a command stamped at phase 0
  // of the load clock is stamped in the new base. Loads keep a queue of
  // their own, since skid starts can fall on either side of them. A load
  // arrives here clocks before any lane stamped at or after it.
  //
  // An entry holds loads in consecutive clocks, from its lower to its upper
  // end, so a load in every clock takes one entry. Loads fall on phase 0, so
  // a load of the entry lies between two lanes of its span exactly when the
  // two lie in different clocks. An entry that the released time has passed
  // folds into a flag that marks the next lane, which lies above it.
  //
  // The queue is sized so that it never fills. A record waits in its skid
  // buffer at most SkidWait clocks, and with empty skid buffers the
  // released time seen here trails a load's clock by four clocks more than
  // the load does, so every entry lies in the LoadLag clocks above the
  // released time (one clock of margin included). Entries are separated by
  // a clock without a load, and a load in the clock after the last entry
  // extends it.
  localparam int unsigned SkidWait = (Cfg.SkidDepth * Cfg.NumSubch - 1) / NumLanes;
  localparam int unsigned LoadLag = SkidWait + 5;
  localparam int unsigned LoadSlots = (LoadLag - 1) / 2 + 1;
  localparam int unsigned PhaseBits = $clog2(PhasesPerClock);

  typedef logic [ITimeWidth-PhaseBits-1:0] clock_t;

  // One less than a clock number, each bit flipped where every lower bit is
  // zero. The ORs of the lower bits are formed as a prefix tree.
  function automatic clock_t clock_before(clock_t value);
    clock_t any_below;
    any_below = value << 1;
    for (int span = 1; span < $bits(clock_t); span *= 2) begin
      any_below = any_below | (any_below << span);
    end
    return value ^ ~any_below;
  endfunction

  logic                                    load_push;
  logic      [LoadSlots-1:0]               load_mark_valid_q;
  pd_itime_t [LoadSlots-1:0]               load_low_q;
  pd_itime_t [LoadSlots-1:0]               load_high_q;
  logic                                    load_next_q;
  logic                                    last_lane_valid_q;
  clock_t                                  last_lane_clock_q;
  clock_t                                  last_lane_clock;
  logic      [NumLanes-1:0]                new_clock;
  logic      [LoadSlots-1:0][NumLanes-1:0] low_reached;
  logic      [LoadSlots-1:0][NumLanes-1:0] high_reached;
  logic      [LoadSlots-1:0]               load_tail;
  logic      [LoadSlots-1:0]               load_passed;
  logic      [LoadSlots-1:0]               load_released;
  logic      [LoadSlots-1:0]               load_leave;
  logic      [LoadSlots:0]                 load_shift;
  marks_t                                  load_marks;
  pd_itime_t                               tail_high;
  logic                                    load_tail_left;
  logic                                    load_extend;
  logic      [LoadSlots-1:0]               load_valid_next;
  pd_itime_t [LoadSlots-1:0]               load_low_next;
  pd_itime_t [LoadSlots-1:0]               load_high_next;

  assign load_push = capture_q && load_valid_q && load_itime_q != '0;

  // each lane against the clock of the lane before it
  always_comb begin
    last_lane_clock = last_lane_clock_q;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (arrived[lane].valid) begin
        last_lane_clock = lanes_q[lane].itime[ITimeWidth-1:PhaseBits];
      end
    end
    new_clock[0] = !last_lane_valid_q || lanes_q[0].itime[ITimeWidth-1:PhaseBits] != last_lane_clock_q;
    for (int lane = 1; lane < NumLanes; lane++) begin
      new_clock[lane] = lanes_q[lane].itime[ITimeWidth-1:PhaseBits] !=
          lanes_q[lane-1].itime[ITimeWidth-1:PhaseBits];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_lane_valid_q <= 1'b0;
    end else if (!capture_q) begin
      last_lane_valid_q <= 1'b0;
    end else if (has_lanes) begin
      last_lane_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    last_lane_clock_q <= last_lane_clock;
  end

  // Lane k is marked by an entry whose lower end it reaches, in a clock after
  // lane k - 1, where lane k - 1 lies below the upper end. An entry still
  // queued lies above every lane that arrived before.
  always_comb begin
    load_marks  = '0;
    load_passed = '0;
    for (int slot = 0; slot < LoadSlots; slot++) begin
      load_tail[slot] = load_mark_valid_q[slot] &&
          (slot == LoadSlots - 1 || !load_mark_valid_q[(slot+1)%LoadSlots]);
      for (int lane = 0; lane < NumLanes; lane++) begin
        low_reached[slot][lane]  = arrived[lane].valid && lanes_q[lane].itime >= load_low_q[slot];
        high_reached[slot][lane] = arrived[lane].valid && lanes_q[lane].itime >= load_high_q[slot];
        if (load_mark_valid_q[slot] && high_reached[slot][lane]) begin
          load_passed[slot] = 1'b1;
        end
        if (load_mark_valid_q[slot] && low_reached[slot][lane] && new_clock[lane] &&
            (lane == 0 || !high_reached[slot][lane-1])) begin
          load_marks[lane] = 1'b1;
        end
      end
      load_released[slot] = load_mark_valid_q[slot] && load_high_q[slot] <= released_q;
    end
    if (load_next_q && arrived[0].valid) begin
      load_marks[0] = 1'b1;
    end
  end

  // Passed and released entries leave from the front. Both lie below every
  // entry that stays, so the shift is picked as for the skid starts.
  always_comb begin
    load_leave = load_passed | load_released;
    for (int shift = 0; shift <= LoadSlots; shift++) begin
      load_shift[shift] = (shift == 0 || load_leave[(shift+LoadSlots-1)%LoadSlots]) &&
          (shift == LoadSlots || !load_leave[shift%LoadSlots]);
    end
    load_valid_next = '0;
    load_low_next   = '0;
    load_high_next  = '0;
    tail_high       = '0;
    for (int slot = 0; slot < LoadSlots; slot++) begin
      for (int shift = 0; slot + shift < LoadSlots; shift++) begin
        load_valid_next[slot] |= load_shift[shift] && load_mark_valid_q[slot+shift];
        load_low_next[slot]   |= {ITimeWidth{load_shift[shift]}} & load_low_q[slot+shift];
        load_high_next[slot]  |= {ITimeWidth{load_shift[shift]}} & load_high_q[slot+shift];
      end
      tail_high |= {ITimeWidth{load_tail[slot]}} & load_high_q[slot];
    end

    // a new load extends the last entry or joins behind it
    load_tail_left = |(load_tail & load_leave);
    load_extend    = load_push && load_mark_valid_q != '0 && !load_tail_left &&
        tail_high[ITimeWidth-1:PhaseBits] == clock_before(load_itime_q[ITimeWidth-1:PhaseBits]);
    for (int slot = 0; slot < LoadSlots; slot++) begin
      if (load_extend && load_valid_next[slot] &&
          (slot == LoadSlots - 1 || !load_valid_next[(slot+1)%LoadSlots])) begin
        load_high_next[slot] = load_itime_q;
      end
    end
    if (load_push && !load_extend) begin
      for (int slot = LoadSlots - 1; slot >= 0; slot--) begin
        if (!load_valid_next[slot]) begin
          load_low_next[slot]  = load_itime_q;
          load_high_next[slot] = load_itime_q;
        end
      end
      load_valid_next = {load_valid_next[LoadSlots-2:0], 1'b1} | load_valid_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_mark_valid_q <= '0;
      load_next_q       <= 1'b0;
    end else if (!capture_q) begin
      load_mark_valid_q <= '0;
      load_next_q       <= 1'b0;
    end else begin
      load_mark_valid_q <= load_valid_next;
      load_next_q       <= (|(load_released & ~load_passed)) || (load_next_q && !has_lanes);
    end
  end

  always_ff @(posedge clk_i) begin
    load_low_q  <= load_low_next;
    load_high_q <= load_high_next;
  end

  assign arrived_marks = skid_marks | load_marks;

  // The tail bundle collects lanes while the FIFO is backed up and leaves
  // with five, so that a backlog drains faster than one clock of lanes per
  // clock. Without a backlog the lanes pass it in the clock they arrive.
  localparam int unsigned Joined = 2 * NumLanes;

  logic                                 push_valid;
  logic                                 push_ready;
  logic                                 lanes_go;
  bundle_t                              push_bundle;
  logic          [      CountWidth-1:0] count;
  logic                                 backed_up;
  logic                                 tail_gap_valid_q;
  gap_slot_t                            tail_gap_q;
  pd_lane_t      [        NumLanes-1:0] tail_lanes_q;
  marks_t                               tail_marks_q;
  record_index_t                        tail_count_q;
  logic                                 tail_empty;
  bundle_t                              tail;
  gap_slot_t                            taken_gap;
  pd_lane_t      [          Joined-1:0] joined;
  logic          [          Joined-1:0] joined_marks;
  logic          [$clog2(Joined+1)-1:0] joined_count;
  logic                                 next_gap_valid;
  gap_slot_t                            next_gap;
  pd_lane_t      [        NumLanes-1:0] next_lanes;
  marks_t                               next_marks;
  record_index_t                        next_count;

  assign backed_up  = count != '0;
  assign tail_empty = !tail_gap_valid_q && tail_count_q == '0;

  always_comb begin
    tail.gap       = tail_gap_q;
    tail.gap.valid = tail_gap_valid_q;
    tail.lanes     = tail_lanes_q;
    tail.marks     = tail_marks_q;
    for (int lane = 0; lane < NumLanes; lane++) begin
      tail.lanes[lane].valid = record_index_t'(lane) < tail_count_q;
    end
    taken_gap       = '0;
    taken_gap.valid = 1'b1;
    taken_gap.itime = trace_gap_rec.itime;
    taken_gap.ts    = trace_gap_rec.ts;
    taken_gap.data  = trace_gap_rec.data[GapBytes*8-1:0];
  end

  // held lanes followed by the arriving ones
  always_comb begin
    joined       = '0;
    joined_marks = '0;
    for (int lane = 0; lane < Joined; lane++) begin
      if (lane < NumLanes && record_index_t'(lane) < tail_count_q) begin
        joined[lane]       = tail.lanes[lane];
        joined_marks[lane] = tail.marks[lane];
      end
      for (int slot = 0; slot < NumLanes; slot++) begin
        if (lane >= slot && lane - slot == int'(tail_count_q) && arrived[slot].valid) begin
          joined[lane]       = arrived[slot];
          joined_marks[lane] = arrived_marks[slot];
        end
      end
    end
    joined_count = ($clog2(Joined + 1))'(tail_count_q) + ($clog2(Joined + 1))'(lane_count);
  end

  // A gap follows every lane already held, so it only starts an empty tail,
  // and the lanes of its clock follow it. One that must leave in parts holds
  // back the lanes, so that no command overtakes the rest of its run, and
  // those lanes join the run.
  always_comb begin
    push_valid     = 1'b0;
    push_bundle    = tail;
    trace_gap_take = 1'b0;
    lanes_go       = 1'b0;
    next_gap_valid = tail_gap_valid_q;
    next_gap       = tail_gap_q;
    next_lanes     = tail_lanes_q;
    next_marks     = tail_marks_q;
    next_count     = tail_count_q;

    if (trace_gap_pending && capture_q) begin
      if (tail_empty || push_ready) begin
        push_valid     = !tail_empty;
        trace_gap_take = 1'b1;
        lanes_go       = has_lanes && !trace_gap_split;
        next_gap_valid = 1'b1;
        next_gap       = taken_gap;
        next_lanes     = lanes_go ? arrived : '0;
        next_marks     = lanes_go ? arrived_marks : '0;
        next_count     = lanes_go ? lane_count : '0;
        if (tail_empty && push_ready
            && (!backed_up || trace_gap_split || lane_count == record_index_t'(NumLanes))) begin
          push_valid        = 1'b1;
          push_bundle.gap   = taken_gap;
          push_bundle.lanes = next_lanes;
          push_bundle.marks = next_marks;
          next_gap_valid    = 1'b0;
          next_count        = '0;
        end
      end
    end else if (!(has_lanes && !push_ready && 32'(joined_count) > NumLanes)) begin
      lanes_go = has_lanes;
      if (push_ready && 32'(joined_count) >= NumLanes) begin
        push_valid        = 1'b1;
        push_bundle.gap   = tail.gap;
        push_bundle.lanes = joined[NumLanes-1:0];
        push_bundle.marks = joined_marks[NumLanes-1:0];
        next_gap_valid    = 1'b0;
        next_lanes        = joined[Joined-1:NumLanes];
        next_marks        = joined_marks[Joined-1:NumLanes];
        next_count        = record_index_t'(32'(joined_count) - NumLanes);
      end else if (push_ready && !backed_up && (tail_gap_valid_q || joined_count != '0)) begin
        push_valid        = 1'b1;
        push_bundle.gap   = tail.gap;
        push_bundle.lanes = joined[NumLanes-1:0];
        push_bundle.marks = joined_marks[NumLanes-1:0];
        next_gap_valid    = 1'b0;
        next_count        = '0;
      end else begin
        next_lanes = joined[NumLanes-1:0];
        next_marks = joined_marks[NumLanes-1:0];
        next_count = record_index_t'(joined_count);
      end
    end
  end

  assign trace_lost = has_lanes && !lanes_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_gap_valid_q <= 1'b0;
      tail_count_q     <= '0;
    end else if (!capture_q) begin
      tail_gap_valid_q <= 1'b0;
      tail_count_q     <= '0;
    end else begin
      tail_gap_valid_q <= next_gap_valid;
      tail_count_q     <= next_count;
    end
  end

  always_ff @(posedge clk_i) begin
    tail_gap_q   <= next_gap;
    tail_lanes_q <= next_lanes;
    tail_marks_q <= next_marks;
  end

  // bundle queue
  logic    fifo_push;
  logic    fifo_valid;
  logic    fifo_pop;
  stored_t pushed;
  stored_t popped;

  assign pushed = '{spare: '0, bundle: push_bundle};

  pd_fifo #(
    .T    (stored_t),
    .Depth(Depth)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(fifo_push),
    .push_ready_o(push_ready),
    .push_data_i (pushed),
    .pop_valid_o (fifo_valid),
    .pop_ready_i (fifo_pop),
    .pop_data_o  (popped),
    .count_o     (count)
  );

  // Output register. It holds the records of one bundle, formatted, and a
  // bundle that finds it free and the FIFO empty goes straight into it. With
  // the codec off the bundle is sent for one clock against credits for a
  // whole bundle. With the codec on it is offered until a clock in which the
  // codec's ready is high.
  logic                        head_valid_q;
  pd_rec_t       [Records-1:0] head_recs_q;
  logic          [Records-1:0] head_marks_q;
  record_index_t               head_count_q;
  logic                        head_move;
  logic                        head_free;
  logic                        head_bypass;
  logic                        head_load;
  logic                        send_ok;
  logic          [$clog2(CmdCredits+1)-1:0] cmd_credits;
  bundle_t                     loading;
  pd_rec_t                     loading_gap;
  pd_rec_t       [Records-1:0] loading_recs;
  logic          [Records-1:0] loading_marks;
  record_index_t               loading_count;

  // The mode is copied here, so that the register block's output does not
  // reach the load enables in the clock. It changes only while capture is
  // off.
  logic codec_q;
  logic cmd_enough;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      codec_q <= 1'b0;
    end else begin
      codec_q <= codec_i;
    end
  end

  pd_credit_count #(
    .Depth      (CmdCredits),
    .SendWidth  (RecordIndexWidth),
    .ReturnWidth(3),
    .Need       (Records)
  ) u_cmd_credits (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .sent_i  ((head_valid_q && !codec_q) ? head_count_q : '0),
    .return_i(codec_q ? 3'd0 : cmd_credit_i),
    .avail_o (cmd_credits),
    .enough_o(cmd_enough)
  );

  assign send_ok     = codec_q || cmd_enough;
  assign head_move   = head_valid_q && (!codec_q || cmd_ready_i);
  assign head_free   = !head_valid_q || head_move;
  assign fifo_pop    = head_free && send_ok && fifo_valid;
  assign head_bypass = head_free && send_ok && !fifo_valid && push_valid;
  assign fifo_push   = push_valid && !head_bypass;
  assign head_load   = fifo_pop || head_bypass;
  assign loading     = fifo_valid ? popped.bundle : push_bundle;

  always_comb begin
    loading_gap                      = '0;
    loading_gap.valid                = loading.gap.valid;
    loading_gap.itime                = loading.gap.itime;
    loading_gap.ts                   = loading.gap.ts;
    loading_gap.cls                  = CLS_GAP;
    loading_gap.subch                = pd_subch_t'(Subch);
    loading_gap.len                  = 6'(GapBytes);
    loading_gap.data[GapBytes*8-1:0] = loading.gap.data;
  end

  pd_raw_format #(
    .Subch(Subch)
  ) u_format (
    .escape_i(!codec_q),  // the codec codes the real command code
    .gap_i  (loading_gap),
    .lanes_i(loading.lanes),
    .recs_o (loading_recs)
  );

  always_comb begin
    logic [Records-1:0] placed;
    placed        = loading.gap.valid ? {loading.marks, 1'b0} : {1'b0, loading.marks};
    loading_count = '0;
    for (int index = 0; index < Records; index++) begin
      loading_marks[index] = placed[index] && loading_recs[index].valid;
      if (loading_recs[index].valid) begin
        loading_count = record_index_t'(index + 1);
      end
    end
  end

  // A bundle queued before the capture start holds only records stamped
  // before it, because the tail is cleared while capture is off, and it is
  // dropped here so that no codec sees it after its context restarts.
  logic      head_keep;
  logic      head_drop;
  pd_itime_t loading_itime;

  assign loading_itime = loading.gap.valid ? loading.gap.itime : loading.lanes[0].itime;
  assign head_keep     = head_load && capture_q && loading_itime >= start_i;
  assign head_drop     = head_load && !head_keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_count_q <= '0;
    end else if (head_free) begin
      head_valid_q <= head_keep;
      head_count_q <= head_keep ? loading_count : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_recs_q  <= loading_recs;
      head_marks_q <= loading_marks;
    end
  end

  always_comb begin
    for (int slot = 0; slot < Records; slot++) begin
      cmd_recs_o[slot]       = head_recs_q[slot];
      cmd_recs_o[slot].valid = head_recs_q[slot].valid && head_valid_q;
    end
  end

  assign cmd_marks_o = head_marks_q;

  // Bound on what is sent in the next clock or later, registered. A head
  // that moves in this clock has reached its receiver by then, so it is left
  // out. Records behind the head are later than its first one.
  pd_itime_t cmd_bound;
  pd_itime_t cmd_bound_q;

  always_comb begin
    if (head_valid_q && !head_move) begin
      cmd_bound = head_recs_q[0].itime;
    end else if (fifo_valid) begin
      cmd_bound = popped.bundle.gap.valid ? popped.bundle.gap.itime
                                          : popped.bundle.lanes[0].itime;
    end else if (tail_gap_valid_q) begin
      cmd_bound = tail_gap_q.itime;
    end else if (tail_count_q != '0) begin
      cmd_bound = tail_lanes_q[0].itime;
    end else if (trace_gap_pending) begin
      cmd_bound = trace_gap_first;
    end else if (has_lanes) begin
      cmd_bound = lanes_q[0].itime;
    end else begin
      cmd_bound = released_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_bound_q <= '0;
    end else begin
      cmd_bound_q <= cmd_bound;
    end
  end

  assign cmd_bound_o = cmd_bound_q;

  // Skid gap records, sent one a clock against credits from a register. The
  // returned credits count from the clock after, which keeps the side
  // queue's register off the gap tracker's count, so the round trip is
  // three clocks and three credits keep one record a clock.
  logic                   skid_valid_q;
  pd_rec_t                skid_rec_q;
  pd_itime_t              skid_bound;
  pd_itime_t              skid_bound_q;
  logic    [1:0]          skid_credits;
  logic                   skid_enough;

  pd_credit_count #(
    .Depth      (SkidCredits),
    .SendWidth  (1),
    .ReturnWidth(1),
    .UseReturn  (1'b0)
  ) u_skid_credits (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .sent_i  (skid_valid_q),
    .return_i(skid_credit_i),
    .avail_o (skid_credits),
    .enough_o(skid_enough)
  );

  assign skid_take = skid_gap_pending && skid_enough;

  logic unused_skid_credits;
  assign unused_skid_credits = ^skid_credits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      skid_bound_q <= '0;
    end else begin
      skid_valid_q <= skid_take;
      skid_bound_q <= skid_bound;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_take) begin
      skid_rec_q <= skid_gap_rec;
    end
  end

  always_comb begin
    skid_rec_o       = skid_rec_q;
    skid_rec_o.valid = skid_valid_q;
  end

  always_comb begin
    if (skid_valid_q) begin
      skid_bound = skid_rec_q.itime;
    end else if (skid_gap_pending) begin
      skid_bound = skid_gap_first;
    end else if (skid_gap_add) begin
      skid_bound = drop_first_itime_q;
    end else begin
      skid_bound = released_q;
    end
  end

  assign skid_bound_o = skid_bound_q;

  // losses and gap events, registered for the register block
  logic [7:0] drop_count;

  assign drop_count = trace_lost ? 8'(lane_count) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_inc_o  <= '0;
      gap_event_o <= 1'b0;
    end else begin
      drop_inc_o  <= drop_count;
      gap_event_o <= trace_gap_take || skid_take;
    end
  end

  // fields that the skid reports for the tracker, and the gap's fixed fields
  logic unused;
  assign unused = ^{drop_i.ranks, drop_i.last_itime, drop_i.last_ts[TsMaxWidth-1:RawTsWidth], popped.spare, skid_gap_split, trace_gap_rec.valid, trace_gap_rec.cls,
                    drop_i.first_phase, trace_gap_rec.subch, trace_gap_rec.len, trace_gap_rec.data[255:GapBytes*8]};

`ifndef SYNTHESIS
  // without the codec the head waits empty only for credits
  ap_fifo_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_valid && !head_valid_q |-> !codec_q || $past(head_drop));

  ap_push_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid |-> push_ready);

  ap_tail_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(tail_count_q) <= NumLanes);

  ap_lost_only_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trace_lost |-> !push_ready || trace_gap_pending);

  ap_head_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> head_count_q != '0 && head_recs_q[0].valid);

  logic [Records-1:0] head_valids;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      head_valids[index] = head_recs_q[index].valid;
    end
  end

  ap_head_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> 32'(head_count_q) == $countones(head_valids));

  ap_sent_with_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_load && !codec_q |-> 32'(cmd_credits) >= 32'(loading_count));

  ap_offered_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    codec_q && head_valid_q && !cmd_ready_i |=> head_valid_q && $stable(head_recs_q));

  ap_sent_above_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> head_recs_q[0].itime >= cmd_bound_o);

  ap_skid_above_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_rec_o.valid |-> skid_rec_o.itime >= skid_bound_o);

  ap_released_monotone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> released_q >= $past(released_q));

  ap_lanes_after_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lanes_i[0].valid |-> lanes_i[0].itime >= released_q);

  ap_drop_after_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_i.valid |-> drop_i.first_itime >= released_q && drop_i.count != '0);


  ap_skid_marks_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_start |-> !mark_valid_q[MarkSlots-1] || mark_passed != '0)
  else $error("pd_trace_fifo: skid gap start with no room in the mark queue");

  ap_skid_drop_after_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_gap_add && has_lanes |-> lanes_q[lane_count-1].itime < drop_first_itime_q);

  // The marks feed only the codec. A lane stamped at or after a load
  // reaches the mark test only once the load is in its queue.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_load_lane_checks
    ap_load_ahead_of_lanes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      codec_q && load_push && arrived[lane].valid |-> lanes_q[lane].itime < load_itime_q)
    else $error("pd_trace_fifo: lane at %0d reached the load marks ahead of the load at %0d",
                lanes_q[lane].itime, load_itime_q);
  end

  ap_load_at_phase_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_push |-> load_itime_q[PhaseBits-1:0] == '0);

  pd_itime_t load_newest;

  always_comb begin
    load_newest = '0;
    for (int slot = 0; slot < LoadSlots; slot++) begin
      if (load_tail[slot]) begin
        load_newest = load_high_q[slot];
      end
    end
  end

  ap_load_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_push |=> load_newest == $past(load_itime_q));

  // a load that opens an entry always finds room
  ap_load_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_push && !load_extend |-> !load_valid_next[LoadSlots-1])
  else $error("pd_trace_fifo: load at %0d found the load queue full", load_itime_q);

  for (genvar slot = 0; slot < LoadSlots; slot++) begin : g_load_checks
    ap_load_span :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_mark_valid_q[slot] |-> load_low_q[slot] <= load_high_q[slot]);

    if (slot > 0) begin : g_order
      ap_load_marks_ordered :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_mark_valid_q[slot] |-> load_mark_valid_q[slot-1] &&
          load_low_q[slot] > load_high_q[slot-1]);
    end
  end

  for (genvar slot = 1; slot < MarkSlots; slot++) begin : g_mark_checks
    ap_skid_marks_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_valid_q[slot] |-> mark_valid_q[slot-1] && mark_itime_q[slot] > mark_itime_q[slot-1]);
  end

  ap_skid_split_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_gap_split |-> skid_gap_pending && skid_gap_rec.data[31:16] == 16'hFFFF);

  for (genvar lane = 1; lane < NumLanes; lane++) begin : g_lane_checks
    ap_lanes_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_i[lane].valid |-> lanes_i[lane-1].valid);

    ap_lanes_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_i[lane].valid |-> lanes_i[lane].itime > lanes_i[lane-1].itime);
  end

  for (genvar index = 1; index < Records; index++) begin : g_head_checks
    ap_head_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q && head_recs_q[index].valid
      |-> head_recs_q[index].itime > head_recs_q[index-1].itime);
  end

  // every arriving lane is kept or counted
  longint unsigned arrived_total;
  longint unsigned pushed_total;
  longint unsigned lost_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_total <= 0;
      pushed_total  <= 0;
      lost_total    <= 0;
    end else begin
      arrived_total <= arrived_total + longint'(lane_count);
      pushed_total  <= pushed_total + (lanes_go ? longint'(lane_count) : 0);
      lost_total    <= lost_total + longint'(drop_count);
    end
  end

  ap_lanes_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arrived_total == pushed_total + lost_total);
`endif

endmodule
