module pd_merge_leaf #(
  parameter  type         entry_t     = logic,
  parameter  int unsigned KeyWidth    = 18,
  parameter  int unsigned RelBits     = 10,
  parameter  int unsigned InWidth     = 1,
  parameter  int unsigned Width       = 1,
  parameter  int unsigned Depth       = 2,
  parameter  bit          BoundLate   = 1'b1,
  // takes the sequencer's bound beside its sender's
  parameter  bit          TrigBound   = 1'b0,
  localparam int unsigned HiWidth     = pd_pkg::ITimeWidth - RelBits,
  localparam int unsigned CountWidth  = $clog2(Width + 1)
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               step_i,
  input  logic                               jump_i,
  input  logic              [   HiWidth-1:0] base_hi_i,
  input  logic              [   HiWidth-1:0] base_next_hi_i,
  input  pd_pkg::pd_rec_t   [   InWidth-1:0] recs_i,
  input  pd_pkg::pd_itime_t                  bound_i,
  input  pd_pkg::pd_itime_t                  trig_bound_i,
  output logic              [CountWidth-1:0] credit_o,
  input  logic                               ready_i,
  output entry_t            [     Width-1:0] out_entries_o,
  output logic              [CountWidth-1:0] out_count_o,
  output logic              [  KeyWidth-1:0] out_bound_o,
  output logic              [  KeyWidth-1:0] ahead_bound_o,
  output logic              [   HiWidth-1:0] wm_hi_o
);

  import pd_pkg::*;

  localparam int unsigned RelWidth = RelBits + 2;
  localparam int unsigned TagWidth = KeyWidth - RelWidth;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [RelWidth-1:0] rel_t;

  // Internal time relative to the merge base, exact inside the two windows
  // of 2^RelBits CK that start at the base. Anything later reads as the end
  // of the second window, which is a valid lower bound for it.
  function automatic logic in_window(logic [HiWidth-1:0] high, logic [HiWidth-1:0] base,
                                     logic [HiWidth-1:0] base_next);
    return high == base || high == base_next;
  endfunction

  function automatic rel_t relative(pd_itime_t itime, logic [HiWidth-1:0] base,
                                    logic [HiWidth-1:0] base_next);
    logic [HiWidth-1:0] high;
    high = itime[ITimeWidth-1:RelBits];
    if (high == base) begin
      return {2'b00, itime[RelBits-1:0]};
    end else if (high == base_next) begin
      return {2'b01, itime[RelBits-1:0]};
    end
    return {2'b10, RelBits'(0)};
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

  localparam int unsigned QueueWidth = $clog2(Depth + 1);
  localparam int unsigned InCountWidth = $clog2(InWidth + 1);
  localparam int unsigned Candidates = Depth + InWidth;

  typedef logic [QueueWidth-1:0] queue_count_t;

  // Input queue. The records that the node does not take in the clock they
  // arrive wait here, and an empty queue hands the arriving records straight
  // on. The sender's credits keep it from overflowing.
  pd_rec_t      [     Depth-1:0] queue_q;
  queue_count_t                  queue_count_q;
  logic         [InCountWidth-1:0] in_count;
  pd_rec_t      [Candidates-1:0] candidate;

  always_comb begin
    in_count = '0;
    for (int index = 0; index < InWidth; index++) begin
      if (recs_i[index].valid) begin
        in_count = InCountWidth'(index + 1);
      end
    end
  end

  // queued records, then the arriving ones
  always_comb begin
    for (int index = 0; index < Candidates; index++) begin
      candidate[index] = '0;
      if (index < Depth && QueueWidth'(index) < queue_count_q) begin
        candidate[index] = queue_q[index];
      end else begin
        for (int slot = 0; slot < InWidth; slot++) begin
          if (32'(slot) + 32'(queue_count_q) == index) begin
            candidate[index] = recs_i[slot];
          end
        end
      end
    end
  end

  // record keys and how many lead with the merge window
  key_t [Width-1:0] rec_key;
  logic [Width-1:0] rec_near;
  logic [CountWidth-1:0] near_count;

  always_comb begin
    logic leading;
    leading    = 1'b1;
    near_count = '0;
    for (int index = 0; index < Width; index++) begin
      rec_key[index] = {
        relative(candidate[index].itime, base_hi_i, base_next_hi_i),
        candidate[index].cls,
        candidate[index].subch
      };
      rec_near[index] = candidate[index].valid &&
          in_window(candidate[index].itime[ITimeWidth-1:RelBits], base_hi_i, base_next_hi_i);
      leading = leading && rec_near[index];
      if (leading) begin
        near_count = CountWidth'(index + 1);
      end
    end
  end

  logic [CountWidth-1:0] take;

  assign take = (ready_i && !jump_i) ? near_count : '0;

  // what is left moves to the front of the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      credit_o      <= '0;
    end else begin
      queue_count_q <= queue_count_q + QueueWidth'(in_count) - QueueWidth'(take);
      credit_o      <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Depth; index++) begin
      for (int shift = 0; shift <= Width; shift++) begin
        if (CountWidth'(shift) == take && index + shift < Candidates) begin
          queue_q[index] <= candidate[index+shift];
        end
      end
    end
  end

  // Lower bound of everything not yet in the node's buffer: the first queued
  // or arriving record, else the sender's bound. It never falls below a
  // record already handed on, which the node relies on.
  //
  // A source's bound may lag its last record and so lie below the base. It
  // is registered first, so that the magnitude compare that finds this case
  // has a clock to itself, and it then reads as the bottom of the window.
  // While nothing is queued or arriving, the bound of the clock before still
  // covers all that is to come.
  //
  // The side leaf also takes the sequencer's bound, which its sender's
  // bound leaves out. Every record to come from the sequencer is a trigger
  // record at or above it, so that bound is a key with the trigger class and
  // passes commands and violations of its own time.
  localparam logic [TagWidth-1:0] TrigTag = {CLS_TRIGGER, pd_subch_t'(0)};

  pd_itime_t bound_q;
  pd_itime_t trig_bound_q;
  logic [HiWidth-1:0] wm_bound_hi;
  key_t      source_key;
  key_t      trig_key;
  key_t      low_key;
  key_t      bound_key;
  key_t      last_taken_q;
  key_t      last_taken;
  key_t      bound_next;

  if (BoundLate) begin : g_bound_register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bound_q      <= '0;
        trig_bound_q <= '0;
      end else begin
        bound_q      <= bound_i;
        trig_bound_q <= trig_bound_i;
      end
    end
  end else begin : g_bound_direct
    assign bound_q      = bound_i;
    assign trig_bound_q = trig_bound_i;
  end

  assign source_key = (bound_q[ITimeWidth-1:RelBits] < base_hi_i) ? '0
                    : {relative(bound_q, base_hi_i, base_next_hi_i), TagWidth'(0)};

  if (TrigBound) begin : g_trig_bound
    assign trig_key = (trig_bound_q[ITimeWidth-1:RelBits] < base_hi_i) ? '0
                    : {relative(trig_bound_q, base_hi_i, base_next_hi_i), TrigTag};

    // The side stream's bound has no class, so a trigger record that reaches
    // it at the sequencer's bound would pull the bound below the trigger key
    // already sent. The bound is held there instead, because the join node
    // has passed violations of that time against it.
    assign low_key = (trig_key < source_key) ?
        ((trig_key < out_bound_o) ? out_bound_o : trig_key) :
        ((source_key < out_bound_o) ? out_bound_o : source_key);
    assign wm_bound_hi = (trig_bound_i[ITimeWidth-1:RelBits] < bound_i[ITimeWidth-1:RelBits]) ?
        trig_bound_i[ITimeWidth-1:RelBits] : bound_i[ITimeWidth-1:RelBits];
  end else begin : g_no_trig_bound
    assign trig_key = '0;
    assign low_key  = source_key;
    assign wm_bound_hi = bound_i[ITimeWidth-1:RelBits];

    logic unused_trig_bound;
    assign unused_trig_bound = ^{trig_bound_q, trig_key};
  end

  assign bound_key = candidate[0].valid ? rec_key[0] : low_key;

  // The bound after the edge is formed for every take beside the take, and
  // rebased there on a step, so that the take only picks one. It is the
  // first record left behind, or the sender's bound of this clock once every
  // record is taken. A sender's bound may leave out the records on the wire,
  // so a leaf that passes on its last record can pass its bound beyond it at
  // the same edge.
  key_t [Width:0] bound_after;
  key_t [Width:0] last_after;

  always_comb begin
    bound_after[0] = (bound_key > last_taken_q) ? bound_key : last_taken_q;
    last_after[0]  = last_taken_q;
    for (int index = 1; index <= Width; index++) begin
      if (index < Width && candidate[index].valid) begin
        bound_after[index] = (rec_key[index] > rec_key[index-1]) ? rec_key[index] : rec_key[index-1];
      end else if (index < Candidates && candidate[index].valid) begin
        bound_after[index] = rec_key[index-1];
      end else begin
        bound_after[index] = (low_key > rec_key[index-1]) ? low_key : rec_key[index-1];
      end
      last_after[index] = rec_key[index-1];
    end
    if (step_i) begin
      for (int index = 0; index <= Width; index++) begin
        bound_after[index] = rebase(bound_after[index]);
        last_after[index]  = rebase(last_after[index]);
      end
    end
  end

  assign bound_next = bound_after[take];
  assign last_taken = last_after[take];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_bound_o  <= '0;
      last_taken_q <= '0;
    end else if (jump_i) begin
      out_bound_o  <= '0;
      last_taken_q <= '0;
    end else begin
      out_bound_o  <= bound_next;
      last_taken_q <= last_taken;
    end
  end

  // The taken records go to the node's buffer in the clock they are taken,
  // and the buffer rebases their keys on a step. The bound above already
  // covers them.
  always_comb begin
    for (int index = 0; index < Width; index++) begin
      out_entries_o[index]           = '0;
      out_entries_o[index].key       = rec_key[index];
      out_entries_o[index].rec       = candidate[index];
      out_entries_o[index].rec.valid = CountWidth'(index) < take;
    end
  end

  assign out_count_o = take;

  // Lower bound of what the node's buffer does not hold before this edge,
  // formed from the sender's bound of this clock. It does not depend on the
  // take, so a node can use it for its own bound in the same clock, one
  // clock ahead of out_bound_o.
  assign ahead_bound_o = candidate[0].valid ? rec_key[0]
                       : ((low_key > last_taken_q) ? low_key : last_taken_q);

  // full-width watermark for the base
  assign wm_hi_o = candidate[0].valid ? candidate[0].itime[ITimeWidth-1:RelBits]
                                      : wm_bound_hi;

`ifndef SYNTHESIS
  ap_record_not_below_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    candidate[0].valid |-> candidate[0].itime[ITimeWidth-1:RelBits] >= base_hi_i);

  ap_taken_rebase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_i && take != '0 |-> rec_key[0][KeyWidth-1-:2] == 2'b01);

  ap_no_take_on_jump :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jump_i |-> take == '0);

  ap_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(queue_count_q) + 32'(in_count) - 32'(take) <= Depth);

  ap_arrivals_behind_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_count_q != '0 && recs_i[0].valid
    |-> recs_i[0].itime >= queue_q[queue_count_q-1'b1].itime);

  ap_arrivals_above_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> !recs_i[0].valid || recs_i[0].itime >= $past(bound_i));

  ap_ahead_below_arrivals :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !step_i && !jump_i |=> !candidate[0].valid || rec_key[0] >= $past(ahead_bound_o));

  // A gap and a command of one time may leave their keys out of order, and
  // the bound then holds at the last record passed on. Its time never passes
  // a record still in the leaf.
  ap_bound_below_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    candidate[0].valid
    |-> rec_key[0][KeyWidth-1-:RelWidth] >= out_bound_o[KeyWidth-1-:RelWidth]);

  ap_queue_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_count_q != '0 |-> queue_q[0].valid);

  if (TrigBound) begin : g_trig_checks
    ap_record_above_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      candidate[0].valid |-> rec_key[0] >= out_bound_o);

    ap_bound_never_falls :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !step_i && !jump_i |=> out_bound_o >= $past(out_bound_o));
  end

  for (genvar index = 1; index < InWidth; index++) begin : g_checks
    ap_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      recs_i[index].valid |-> recs_i[index-1].valid);

    ap_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      recs_i[index].valid |-> recs_i[index].itime >= recs_i[index-1].itime);
  end
`endif

endmodule
