module pd_codec #(
    parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
    parameter int unsigned     Subch      = 0,
    parameter type             ureg_req_t = pd_pkg::pd_ureg_req_t
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   enable_i,
    input  logic                                   capture_i,
    input  logic                                   ending_i,
    input  logic                                   block_start_i,
    input  logic                                   flush_i,
    input  logic                                   load_i,
    input  pd_pkg::pd_itime_t                      load_itime_i,
    input  pd_pkg::pd_rec_t   [pd_pkg::NumLanes:0] in_recs_i,
    input  logic              [pd_pkg::NumLanes:0] in_marks_i,
    input  pd_pkg::pd_itime_t                      in_bound_i,
    output logic                                   in_ready_o,
    output pd_pkg::pd_rec_t   [pd_pkg::NumLanes+1:0] out_recs_o,
    output pd_pkg::pd_itime_t                      out_bound_o,
    input  logic              [               2:0] out_credit_i,
    input  ureg_req_t                              ureg_req_i,
    output logic              [              31:0] rdata_o
);

  import pd_pkg::*;

  localparam int unsigned Records = NumLanes + 1;
  localparam int unsigned Coded = Records + 1;
  localparam int unsigned CountWidth = $clog2(Coded + 1);
  localparam int unsigned Credits = 2 * CmdSendMax;
  localparam int unsigned CreditWidth = $clog2(Credits + 1);
  localparam int unsigned BanksPerRank = Cfg.NumBankGroups * Cfg.NumBanksPerGroup;
  localparam int unsigned Entries = Cfg.NumRanks * BanksPerRank;
  localparam int unsigned EntryWidth = $clog2(Entries);

  // raw record fields
  localparam int unsigned RowLsb = 18;
  localparam int unsigned ColLsb = 36;
  localparam int unsigned RowValidBit = 95;
  localparam int unsigned GapBytes = 16;

  // counter words of the window
  localparam logic [6:0] CmdsBlock = 7'h21;
  localparam logic [6:0] BytesBlock = 7'h22;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [EntryWidth-1:0] entry_t;

  // flow: the first stage reads a bundle from the input buffer, or straight
  // from the port when the buffer is empty, and the second codes it into the head
  logic   a_valid_q;
  logic   head_valid_q;
  count_t head_count_q;
  logic   head_sent_q;
  logic   head_free;
  logic   a_free;
  logic   a_move;
  logic   accept;

  logic   alone;
  logic   format_move;

  assign head_free   = !head_valid_q || head_sent_q;
  assign a_free      = !a_valid_q || head_free;
  assign a_move      = a_valid_q && head_free;
  assign format_move = (a_valid_q || alone) && head_free;

  // Input buffer of two bundles. Its ready is a register that is high only
  // while the spare place is free, so the merger's credits never reach the
  // trace FIFO's head in the same clock. A bundle that arrives while the
  // buffer is empty and the first stage is free skips the buffer.
  typedef struct packed {
    logic            valid;
    logic            gap;
    pd_itime_t       itime;
    pd_ts_t          ts;
    logic [127:0]    data;
  } in_rec_t;

  typedef struct packed {
    logic    [Records-1:0] marks;
    in_rec_t [Records-1:0] recs;
  } in_bundle_t;

  logic       front_valid_q;
  logic       spare_valid_q;
  in_bundle_t front_q;
  in_bundle_t spare_q;
  in_bundle_t arriving_bundle;
  logic       in_ready_q;
  logic       in_push;

  always_comb begin
    arriving_bundle       = '0;
    arriving_bundle.marks = in_marks_i;
    for (int index = 0; index < Records; index++) begin
      arriving_bundle.recs[index].valid = in_recs_i[index].valid;
      arriving_bundle.recs[index].gap   = in_recs_i[index].cls == CLS_GAP;
      arriving_bundle.recs[index].itime = in_recs_i[index].itime;
      arriving_bundle.recs[index].ts    = in_recs_i[index].ts;
      arriving_bundle.recs[index].data  = in_recs_i[index].data[127:0];
    end
  end

  assign in_push    = in_ready_q && in_recs_i[0].valid;
  assign in_ready_o = in_ready_q;
  assign accept     = enable_i && a_free && (front_valid_q || in_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= enable_i && !(front_valid_q && !accept && (spare_valid_q || in_push));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (!enable_i || !capture_i) begin
      // nothing waits across a restart of the context
      front_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (!front_valid_q) begin
      front_valid_q <= in_push && !accept;
    end else if (accept) begin
      front_valid_q <= spare_valid_q || in_push;
      spare_valid_q <= 1'b0;
    end else if (in_push) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!front_valid_q || accept) begin
      front_q <= spare_valid_q ? spare_q : arriving_bundle;
    end
    if (in_push && !spare_valid_q) begin
      spare_q <= arriving_bundle;
    end
  end

  logic block_start_q;
  logic ending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_start_q <= 1'b0;
      ending_q      <= 1'b0;
    end else begin
      block_start_q <= block_start_i;
      ending_q      <= ending_i;
    end
  end

  // first stage
  pd_codec_in_t [Records-1:0] a_recs_q;
  logic         [Records-1:0] a_marks_q;
  logic         [Records-1:0] a_live_q;
  logic         [Records-1:0] a_cmds_q;
  logic         [Records-1:0] a_refs_q;
  pd_rec_t                    a_gap_q;
  in_bundle_t                 source;

  assign source = front_valid_q ? front_q : arriving_bundle;

  // The last command ahead of the bundle that the first stage takes is the
  // first stage's own last one, which is coded in the same clock, or else
  // the last one coded. Every command's delta to the one before it is then
  // formed here, and the coding stage's join chain starts from registers.
  pd_itime_t last_itime_q;
  pd_ts_t    last_ts_q;
  pd_itime_t before_itime;
  pd_ts_t    before_ts;

  always_comb begin
    before_itime = last_itime_q;
    before_ts    = last_ts_q;
    for (int index = 0; index < Records; index++) begin
      if (a_cmds_q[index]) begin
        before_itime = a_recs_q[index].itime;
        before_ts    = a_recs_q[index].ts;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_itime_q <= '0;
      last_ts_q    <= '0;
    end else if (!capture_i || !enable_i) begin
      last_itime_q <= '0;
      last_ts_q    <= '0;
    end else if (a_move) begin
      last_itime_q <= before_itime;
      last_ts_q    <= before_ts;
    end
  end

  // fields of the records taken
  pd_codec_in_t [Records-1:0] arriving;
  entry_t       [Records-1:0] entry;
  logic         [Records-1:0] entry_ok;
  logic         [Records-1:0] row_write;
  logic         [Records-1:0] arriving_cmd;
  logic         [Records-1:0] arriving_ref;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      pd_codec_in_t parsed;
      pd_itime_t    prev_itime;
      pd_ts_t       prev_ts;
      logic [16:0]  behind_gap;
      parsed           = '0;
      parsed.valid     = source.recs[index].valid;
      parsed.gap       = source.recs[index].gap;
      parsed.itime     = source.recs[index].itime;
      parsed.ts        = source.recs[index].ts;
      parsed.cmd       = source.recs[index].data[4:0];
      parsed.ap        = source.recs[index].data[5];
      parsed.rank      = source.recs[index].data[12:9];
      parsed.bg        = source.recs[index].data[15:13];
      parsed.bank      = source.recs[index].data[17:16];
      parsed.field     = source.recs[index].data[RowLsb+:RowWidth];
      parsed.col       = source.recs[index].data[ColLsb+:ColWidth];
      parsed.row_valid = source.recs[index].data[RowValidBit];
      if (index == 0) begin
        prev_itime = before_itime;
        prev_ts    = before_ts;
      end else begin
        prev_itime = source.recs[index-1].itime;
        prev_ts    = source.recs[index-1].ts;
      end
      {parsed.pair_near, parsed.pair_delta} = codec_delta(
        source.recs[index].itime,
        prev_itime,
        source.recs[index].ts,
        prev_ts,
        Cfg.TsWidth
      );

      // Behind a gap in the first slot the second record pairs with the
      // command before the bundle. Both deltas are formed and the gap bit
      // picks one, so the class decode stays off the subtract's inputs.
      if (index == 1) begin
        behind_gap = codec_delta(
          source.recs[index].itime,
          before_itime,
          source.recs[index].ts,
          before_ts,
          Cfg.TsWidth
        );
        if (source.recs[0].gap) begin
          {parsed.pair_near, parsed.pair_delta} = behind_gap;
        end
      end
      arriving[index] = parsed;

      arriving_cmd[index] = source.recs[index].valid && !source.recs[index].gap;
      arriving_ref[index] = arriving_cmd[index] && parsed.field == '0 &&
          parsed.cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB};

      entry_ok[index] = 32'(parsed.rank) < Cfg.NumRanks &&
          32'(parsed.bg) < Cfg.NumBankGroups && 32'(parsed.bank) < Cfg.NumBanksPerGroup;
      entry[index] = entry_t'(32'(parsed.rank) * BanksPerRank +
                              32'(parsed.bg) * Cfg.NumBanksPerGroup + 32'(parsed.bank));
      row_write[index] = source.recs[index].valid && !parsed.gap && entry_ok[index] &&
          (parsed.cmd == CMD_ACT ||
           ((parsed.cmd == CMD_RD || parsed.cmd == CMD_WR) && parsed.row_valid));
    end
  end

  // Rows that a decoder holds, one entry per bank, in flip-flops: every
  // bundle reads five entries and writes up to five.
  logic    [Entries-1:0] held_valid_q;
  pd_row_t [Entries-1:0] held_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
    end else begin
      if (!capture_i || block_start_q) begin
        held_valid_q <= '0;
      end
      if (accept && capture_i) begin
        for (int index = 0; index < Records; index++) begin
          if (row_write[index]) begin
            held_valid_q[entry[index]] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int index = 0; index < Records; index++) begin
        if (row_write[index]) begin
          held_row_q[entry[index]] <= arriving[index].field;
        end
      end
    end
  end

  // the rows the table held, then the writes of earlier records of the bundle
  pd_codec_in_t [Records-1:0] looked_up;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      looked_up[index]            = arriving[index];
      looked_up[index].held_valid = entry_ok[index] && held_valid_q[entry[index]];
      looked_up[index].held_row   = held_row_q[entry[index]];
      for (int prior = 0; prior < index; prior++) begin
        if (row_write[prior] && entry[prior] == entry[index]) begin
          looked_up[index].held_valid = 1'b1;
          looked_up[index].held_row   = arriving[prior].field;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (!enable_i || !capture_i) begin
      a_valid_q <= 1'b0;
    end else if (accept) begin
      a_valid_q <= 1'b1;
    end else if (a_move) begin
      a_valid_q <= 1'b0;
    end
  end

  // Each record's valid, command and refresh bits of the first stage, kept
  // clear while the stage is empty. The coding stage's join chain starts
  // from these rather than from the stage's valid bit and the record fields.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_live_q <= '0;
      a_cmds_q <= '0;
      a_refs_q <= '0;
    end else if (!enable_i || !capture_i) begin
      a_live_q <= '0;
      a_cmds_q <= '0;
      a_refs_q <= '0;
    end else if (accept) begin
      for (int index = 0; index < Records; index++) begin
        a_live_q[index] <= source.recs[index].valid;
      end
      a_cmds_q <= arriving_cmd;
      a_refs_q <= arriving_ref;
    end else if (a_move) begin
      a_live_q <= '0;
      a_cmds_q <= '0;
      a_refs_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a_recs_q            <= looked_up;
      a_marks_q           <= source.marks;
      a_gap_q             <= '0;
      a_gap_q.valid       <= source.recs[0].valid;
      a_gap_q.itime       <= source.recs[0].itime;
      a_gap_q.ts          <= source.recs[0].ts;
      a_gap_q.cls         <= CLS_GAP;
      a_gap_q.subch       <= pd_subch_t'(Subch);
      a_gap_q.len         <= 6'(GapBytes);
      a_gap_q.data[127:0] <= source.recs[0].data;
    end
  end

  // codec state
  pd_codec_ctx_t               state_q;
  logic                        force_q;
  pd_codec_run_t               held_q;
  logic                        flush_q;
  pd_codec_ctx_t               state_next;
  logic                        force_next;
  pd_codec_run_t               held_next;
  pd_rec_t       [  Coded-1:0] coded;
  logic          [        7:0] cmds;
  count_t                      coded_count;
  logic          [        7:0] bytes;

  // The held run comes first, as the first member it would be written with.
  pd_codec_in_t  [  Coded-1:0] format_recs;
  logic          [  Coded-1:0] format_marks;
  logic          [  Coded-1:0] format_cmds;
  logic          [  Coded-1:0] format_refs;

  always_comb begin
    format_recs             = '0;
    format_marks            = '0;
    format_cmds             = '0;
    format_refs             = '0;
    format_recs[0].valid    = held_q.valid;
    format_recs[0].itime    = held_q.last_itime;
    format_recs[0].ts       = TsMaxWidth'(held_q.first_ts);
    format_recs[0].cmd      = held_q.cmd;
    format_recs[0].ap       = held_q.ap;
    format_recs[0].rank     = held_q.rank;
    format_recs[0].bg       = held_q.bg;
    format_recs[0].bank     = held_q.bank;
    format_recs[0].pair_near  = held_q.first_near;
    format_recs[0].pair_delta = held_q.first_delta;
    format_marks[0]         = held_q.first_forced;
    for (int index = 0; index < Records; index++) begin
      format_recs[index+1]       = a_recs_q[index];
      format_recs[index+1].valid = a_live_q[index];
      format_marks[index+1]      = a_marks_q[index];
      format_cmds[index+1]       = a_cmds_q[index];
      format_refs[index+1]       = a_refs_q[index];
    end
  end

  // A held run is due once nothing of the subchannel can arrive at its next
  // member's time, and it is placed there, or earlier at an idle-timeout
  // flush. A time load makes it due just before the load's internal time,
  // because a decoder must read its members ahead of the time-load record,
  // in the time base they were stamped in. Commands stamped before a load
  // still reach the codec after the load's record has passed it, and further
  // loads can follow in that time, so every load waits in a queue until the
  // watermark has passed it. The run is due before the first queued load
  // after its last member, never a later one.
  //
  // The due time is a register formed from the held run of the clock
  // before, and the watermark it bounds is compared with the register of
  // the clock before too, so that neither the held run's add nor the trace
  // FIFO's bound reaches the head register. For the clock after the held run
  // changes the due time is not yet known, and the CK after the run's last
  // member stands in for it. The due time lies at least that far out unless
  // a load falls on that CK, and then the last member itself stands in.
  //
  // A last member inside a wide tail keeps the run open, because the
  // refresh after it may still join. The run is then placed at its last
  // member and the bound is capped there, since a load that the queue no
  // longer tells apart may follow that member by one CK. Such a run is due
  // once the watermark has passed the tail's upper end, or at its own due
  // time where that comes first.
  logic        load_q;
  pd_itime_t   load_itime_q;
  logic [16:0] due_low;
  pd_itime_t   due_step;
  logic        load_first;
  pd_itime_t   before_load;
  pd_itime_t   due_q;
  logic        due_valid_q;
  pd_itime_t   behind;
  pd_itime_t   behind_q;
  logic        load_after_last;
  pd_itime_t   after_last;
  pd_itime_t   cap;
  logic        due_passed;
  logic        close;
  logic        held_late;
  pd_itime_t   held_itime;
  logic        held_inside;
  logic        upper_soon;
  logic        due_inside_q;

  // One less than the load's time, each bit flipped where every lower bit is
  // zero. The ORs of the lower bits are formed as a prefix tree.
  function automatic pd_itime_t one_less(pd_itime_t value);
    pd_itime_t any_below;
    any_below = value << 1;
    for (int span = 1; span < ITimeWidth; span *= 2) begin
      any_below = any_below | (any_below << span);
    end
    return value ^ ~any_below;
  endfunction

  // Whether one time lies below another, combined in a tree of halves so
  // that a time from the input port passes few gates.
  function automatic logic itime_below(pd_itime_t lower, pd_itime_t upper);
    pd_itime_t less;
    pd_itime_t same;
    less = ~lower & upper;
    same = ~(lower ^ upper);
    for (int span = 1; span < ITimeWidth; span *= 2) begin
      for (int bit_index = 0; bit_index + span < ITimeWidth; bit_index += 2 * span) begin
        less[bit_index] = less[bit_index+span] | (same[bit_index+span] & less[bit_index]);
        same[bit_index] = same[bit_index+span] & same[bit_index];
      end
    end
    return less[0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q       <= 1'b0;
      load_itime_q <= '0;
    end else if (!capture_i || !enable_i) begin
      load_q       <= 1'b0;
      load_itime_q <= '0;
    end else begin
      load_q <= load_i && load_itime_i != '0;
      if (load_i) begin
        load_itime_q <= load_itime_i;
      end
    end
  end

  // Queue of pending loads, oldest first, each kept as the CK before it,
  // as deep as the side queue's queue of time-load records. The oldest load
  // leaves once the watermark of the clock before lies above that CK and no
  // held run lies below the load, so a run that waits for the head keeps its
  // load. One load leaves a clock, which keeps the shift to a two-way choice.
  // A load that the watermark has passed is below every later run, so it
  // does no harm while it waits to leave.
  //
  // No load is dropped. One that finds the queue full widens the last entry
  // into an interval from its own CK to the CK before the newest load, and
  // every later load widens it again while it is the last.
  localparam int unsigned LoadSlots = Cfg.SideFifoDepth;

  logic      [LoadSlots-1:0] pending_valid_q;
  pd_itime_t [LoadSlots-1:0] pending_before_q;
  logic                      wide_q;
  pd_itime_t                 upper_q;
  logic      [LoadSlots-1:0] pending_tail;
  logic                      upper_reached;
  logic      [LoadSlots-1:0] pending_inside;
  logic      [LoadSlots-1:0] pending_reached;
  logic      [LoadSlots-1:0] pending_first;
  logic      [LoadSlots-1:0] pending_soon;
  logic      [LoadSlots-1:0] pending_at_last;
  logic                      pending_gone;
  logic                      tail_gone;
  logic                      widen;
  pd_itime_t                 load_ck_before;
  logic      [LoadSlots-1:0] pending_valid_next;
  pd_itime_t [LoadSlots-1:0] pending_before_next;

  assign due_low  = {1'b0, held_q.last_itime[15:0]} +
                    {1'b0, held_q.count > 5'd1 ? held_q.spacing : 16'hFFFF};
  assign due_step = {held_q.last_itime[ITimeWidth-1:16] + (ITimeWidth - 16)'(due_low[16]), due_low[15:0]};

  // the upper end of a wide tail at or above the last member
  assign upper_reached = wide_q && !itime_below(upper_q, held_q.last_itime);

  // The first queued load after the held run's last member. Each entry is
  // compared with the last member in its upper 48 and its low 16 bits apart.
  // Whether it lies below the due time is taken from the low bits against
  // the add and from the upper bits against the last member's, equal or one
  // more as the carry picks, so the add's carry does not ripple into a
  // compare.
  always_comb begin
    load_first  = 1'b0;
    before_load = '0;
    for (int slot = 0; slot < LoadSlots; slot++) begin
      logic upper_above;
      logic upper_same;
      logic upper_next;
      logic lower_below_last;
      logic lower_same;
      logic lower_below_due;
      logic lower_reached;
      upper_above      = itime_below(ITimeWidth'(held_q.last_itime[ITimeWidth-1:16]),
                                     ITimeWidth'(pending_before_q[slot][ITimeWidth-1:16]));
      upper_same       = pending_before_q[slot][ITimeWidth-1:16] == held_q.last_itime[ITimeWidth-1:16];
      upper_next       = codec_is_next(pending_before_q[slot][ITimeWidth-1:16],
                                       held_q.last_itime[ITimeWidth-1:16], ITimeWidth - 16);
      lower_below_last = pending_before_q[slot][15:0] < held_q.last_itime[15:0];
      lower_same       = pending_before_q[slot][15:0] == held_q.last_itime[15:0];
      lower_below_due  = pending_before_q[slot][15:0] < due_low[15:0];
      pending_tail[slot] = pending_valid_q[slot] &&
          (slot == LoadSlots - 1 || !pending_valid_q[(slot+1)%LoadSlots]);
      lower_reached         = pending_valid_q[slot] && (upper_above || (upper_same && !lower_below_last));
      pending_inside[slot]  = pending_tail[slot] && upper_reached && !lower_reached;
      pending_reached[slot] = lower_reached || pending_inside[slot];
      pending_soon[slot]    = (pending_inside[slot] && upper_soon) ||
          (!pending_inside[slot] &&
           (due_low[16] ? upper_same || (upper_next && lower_below_due) : upper_same && lower_below_due));
      pending_at_last[slot] = pending_inside[slot] || (pending_valid_q[slot] && upper_same && lower_same);
    end
    for (int slot = 0; slot < LoadSlots; slot++) begin
      pending_first[slot] = pending_reached[slot] && (slot == 0 || !pending_reached[slot-1]);
      load_first          = load_first | (pending_first[slot] && pending_soon[slot]);
      before_load         = before_load | ({ITimeWidth{pending_first[slot]}} &
          (pending_inside[slot] ? upper_q : pending_before_q[slot]));
    end
  end

  // Whether the wide tail's upper end lies below the run's own due time,
  // split at bit 16 as above. The upper end is at or above the last member.
  always_comb begin
    logic upper_same;
    logic upper_next;
    logic lower_below_due;
    upper_same      = upper_q[ITimeWidth-1:16] == held_q.last_itime[ITimeWidth-1:16];
    upper_next      = codec_is_next(upper_q[ITimeWidth-1:16], held_q.last_itime[ITimeWidth-1:16],
                                    ITimeWidth - 16);
    lower_below_due = upper_q[15:0] < due_low[15:0];
    upper_soon      = due_low[16] ? upper_same || (upper_next && lower_below_due)
                                  : upper_same && lower_below_due;
  end

  assign held_inside = |(pending_first & pending_inside);

  // A passed load leaves from the front, and a new one joins at the back or
  // widens the tail. A wide tail leaves once the watermark has passed its
  // upper end.
  assign pending_gone   = pending_valid_q[0] &&
      ((wide_q && pending_tail[0]) ? itime_below(upper_q, behind_q)
                                   : itime_below(pending_before_q[0], behind_q)) &&
      !(held_q.valid && pending_reached[0]);
  assign tail_gone      = pending_gone && pending_tail[0];
  assign load_ck_before = one_less(load_itime_q);

  always_comb begin
    pending_valid_next  = pending_valid_q;
    pending_before_next = pending_before_q;
    if (pending_gone) begin
      pending_valid_next  = pending_valid_q >> 1;
      pending_before_next = pending_before_q >> ITimeWidth;
    end
    widen = load_q && ((wide_q && !tail_gone) || pending_valid_next[LoadSlots-1]);
    if (load_q && !widen) begin
      for (int slot = 0; slot < LoadSlots; slot++) begin
        if (!pending_valid_next[slot]) begin
          pending_before_next[slot] = load_ck_before;
        end
      end
      pending_valid_next = {pending_valid_next[LoadSlots-2:0], 1'b1} | pending_valid_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= '0;
      wide_q          <= 1'b0;
    end else if (!capture_i || !enable_i) begin
      pending_valid_q <= '0;
      wide_q          <= 1'b0;
    end else begin
      pending_valid_q <= pending_valid_next;
      wide_q          <= widen || (wide_q && !tail_gone);
    end
  end

  always_ff @(posedge clk_i) begin
    pending_before_q <= pending_before_next;
    if (widen) begin
      upper_q <= load_ck_before;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q        <= '0;
      due_valid_q  <= 1'b0;
      due_inside_q <= 1'b0;
      behind_q     <= '0;
    end else begin
      due_q        <= load_first ? before_load : due_step;
      due_valid_q  <= held_q.valid && !format_move;
      due_inside_q <= held_inside;
      behind_q     <= behind;
    end
  end

  assign load_after_last = |pending_at_last;
  assign after_last      = held_q.last_itime + ITimeWidth'(1);
  assign cap             = (due_valid_q && !due_inside_q) ? due_q
                         : ((due_valid_q || load_after_last) ? held_q.last_itime : after_last);

  assign due_passed = due_valid_q && itime_below(due_q, behind_q);
  // The watermark of the clock before can still lie below the last member
  // when the run closes in the clock after it was formed, so the record never
  // takes a time ahead of its own members.
  assign held_late  = !due_passed && due_valid_q && !due_inside_q &&
                      itime_below(held_q.last_itime, behind_q);
  assign held_itime = (due_passed && !due_inside_q) ? due_q : (held_late ? behind_q : held_q.last_itime);
  // Near the end of capture every run is closed, from registers only, so the
  // close stays off the coding stage's join chain.
  assign close      = flush_q || ending_q;
  assign alone      = !a_valid_q && held_q.valid && (due_passed || close);

  pd_codec_format #(
      .Cfg  (Cfg),
      .Subch(Subch)
  ) u_format (
      .recs_i      (format_recs),
      .marks_i     (format_marks),
      .cmds_i      (format_cmds),
      .refs_i      (format_refs),
      .gap_i       (a_gap_q),
      .held_i      (held_q),
      .close_i     (close),
      .held_itime_i(held_itime),
      .state_i     (state_q),
      .force_i     (force_q),
      .recs_o      (coded),
      .held_o      (held_next),
      .state_o     (state_next),
      .force_o     (force_next),
      .count_o     (coded_count),
      .cmds_o      (cmds),
      .bytes_o     (bytes)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      force_q <= 1'b1;
      held_q  <= '0;
      flush_q <= 1'b0;
    end else if (!capture_i || !enable_i) begin
      state_q <= '0;
      force_q <= 1'b1;
      held_q  <= '0;
      flush_q <= 1'b0;
    end else begin
      if (format_move) begin
        state_q <= state_next;
        force_q <= force_next;
        held_q  <= held_next;
      end
      if (format_move) begin
        flush_q <= flush_i && held_next.valid;
      end else if (flush_i && held_q.valid) begin
        flush_q <= 1'b1;
      end
    end
  end

  // Head bundle, sent whole for one clock against credits for a full head.
  // Whether it is sent is settled in the clock before from the credit count,
  // so the merger's credit return only reaches a few flip-flops.
  pd_rec_t    [Coded-1:0] head_recs_q;
  logic       [Coded-1:0] sent_valid_q;
  logic [CreditWidth-1:0] credits;
  logic                   credits_enough;
  logic                   head_valid_next;
  logic                   send_next;


  pd_credit_count #(
    .Depth      (Credits),
    .SendWidth  (CountWidth),
    .ReturnWidth(3),
    .Need       (Coded)
  ) u_credits (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .sent_i  (head_sent_q ? head_count_q : '0),
    .return_i(out_credit_i),
    .avail_o (credits),
    .enough_o(credits_enough)
  );

  assign head_valid_next = head_free ? format_move && coded_count != '0 : head_valid_q;
  assign send_next       = enable_i && head_valid_next && credits_enough;

  logic unused_credits;
  assign unused_credits = ^credits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_count_q <= '0;
      head_sent_q  <= 1'b0;
      sent_valid_q <= '0;
    end else if (!enable_i) begin
      head_valid_q <= 1'b0;
      head_count_q <= '0;
      head_sent_q  <= 1'b0;
      sent_valid_q <= '0;
    end else begin
      if (head_free) begin
        head_valid_q <= format_move && coded_count != '0;
        head_count_q <= format_move ? coded_count : '0;
      end
      head_sent_q <= send_next;
      for (int index = 0; index < Coded; index++) begin
        sent_valid_q[index] <= send_next &&
            (head_free ? coded[index].valid : head_recs_q[index].valid);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (format_move) begin
      head_recs_q <= coded;
    end
  end

  always_comb begin
    for (int index = 0; index < Coded; index++) begin
      out_recs_o[index]       = head_recs_q[index];
      out_recs_o[index].valid = sent_valid_q[index];
    end
  end

  // Bound on everything behind the head, the first stage and the held run
  // included. Each place that may hold the oldest record is compared with
  // every time that the held run's cap and record time are chosen from, and
  // the results are chosen after, so that no compare follows another or the
  // trace FIFO's head.
  localparam int unsigned Places = 4;

  pd_itime_t [Places-1:0] place_itime;
  logic      [Places-1:0] place_sel;
  logic      [Places-1:0] due_below;
  logic      [Places-1:0] last_below;
  logic      [Places-1:0] late_below;
  pd_itime_t              behind_head;
  pd_itime_t              out_bound_q;
  logic                   cap_below;
  logic                   held_below;
  logic                   held_under_cap;

  assign place_itime = {in_bound_i, in_recs_i[0].itime, front_q.recs[0].itime, a_recs_q[0].itime};
  assign place_sel   = {
    !a_valid_q && !front_valid_q && !in_recs_i[0].valid,
    !a_valid_q && !front_valid_q && in_recs_i[0].valid,
    !a_valid_q && front_valid_q,
    a_valid_q
  };

  always_comb begin
    behind     = '0;
    cap_below  = 1'b0;
    held_below = 1'b0;
    for (int place = 0; place < Places; place++) begin
      due_below[place]  = itime_below(due_q, place_itime[place]);
      last_below[place] = itime_below(held_q.last_itime, place_itime[place]);
      late_below[place] = itime_below(behind_q, place_itime[place]);
      behind            = behind | (place_sel[place] ? place_itime[place] : '0);
      cap_below         = cap_below | (place_sel[place] &&
          ((due_valid_q && !due_inside_q) ? due_below[place] : last_below[place]));
      held_below        = held_below | (place_sel[place] &&
          ((due_passed && !due_inside_q) ? due_below[place]
                                         : (held_late ? late_below[place] : last_below[place])));
    end
  end

  assign behind_head    = (held_q.valid && cap_below) ? cap : behind;
  assign held_under_cap = !due_passed && (due_valid_q ?
      (!due_inside_q && (held_late ? itime_below(behind_q, due_q) : itime_below(held_q.last_itime, due_q)))
      : !load_after_last);

  // The bound is registered and covers what is sent in the next clock or
  // later: a head that stays, else the new head and all behind it. A held
  // run written into the new head may take the watermark of the clock
  // before, below the one of this clock, so its time is counted as well.
  //
  // A new head that the credits already cover is on the wire to the merger
  // in the next clock, where the merger's leaf sees it, so the bound then
  // covers only what follows the first stage. This holds only while no run
  // is held and the first stage has no refresh, which could start one.
  pd_itime_t bound_next;
  pd_itime_t behind_stage;
  logic      held_first;
  logic      head_covered;

  assign held_first = held_q.valid && (cap_below ? held_under_cap : held_below);

  always_comb begin
    head_covered = enable_i && credits_enough && a_valid_q && !held_q.valid;
    for (int index = 0; index < Records; index++) begin
      if (a_recs_q[index].valid && !a_recs_q[index].gap &&
          a_recs_q[index].cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB}) begin
        head_covered = 1'b0;
      end
    end
  end

  assign behind_stage = front_valid_q ? front_q.recs[0].itime
                      : (in_recs_i[0].valid ? in_recs_i[0].itime : in_bound_i);

  always_comb begin
    if (!head_free) begin
      bound_next = head_recs_q[0].itime;
    end else if (format_move && head_covered) begin
      bound_next = behind_stage;
    end else if (format_move && held_first) begin
      bound_next = held_itime;
    end else begin
      bound_next = behind_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_bound_q <= '0;
    end else begin
      out_bound_q <= bound_next;
    end
  end

  assign out_bound_o = out_bound_q;

  // counters
  logic [ 7:0] cmds_inc_q;
  logic [ 7:0] bytes_inc_q;
  logic [31:0] cmds_count;
  logic [31:0] bytes_count;
  logic        cmds_sel;
  logic        bytes_sel;

  // The byte count is summed from the head register, a clock later, to keep
  // the sum off the coding path.
  logic        head_new_q;
  logic [ 7:0] head_bytes;

  always_comb begin
    head_bytes = '0;
    for (int index = 0; index < Coded; index++) begin
      if (head_recs_q[index].valid && head_recs_q[index].cls == CLS_COMMAND) begin
        head_bytes = head_bytes + 8'(head_recs_q[index].len);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmds_inc_q  <= '0;
      bytes_inc_q <= '0;
      head_new_q  <= 1'b0;
    end else begin
      cmds_inc_q  <= (format_move && capture_i) ? cmds : '0;
      head_new_q  <= format_move && capture_i;
      bytes_inc_q <= head_new_q ? head_bytes : '0;
    end
  end

  assign cmds_sel  = ureg_req_i.addr[9:3] == CmdsBlock && ureg_req_i.addr[2:0] == 3'(Subch);
  assign bytes_sel = ureg_req_i.addr[9:3] == BytesBlock && ureg_req_i.addr[2:0] == 3'(Subch);

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (8)
  ) u_cmds (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(ureg_req_i.write && cmds_sel),
      .inc_i  (cmds_inc_q),
      .count_o(cmds_count)
  );

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (8)
  ) u_bytes (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(ureg_req_i.write && bytes_sel),
      .inc_i  (bytes_inc_q),
      .count_o(bytes_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_o <= '0;
    end else begin
      rdata_o <= cmds_sel ? cmds_count : (bytes_sel ? bytes_count : '0);
    end
  end

  // the raw records' subchannel, length and timestamp are known already
  logic unused;
  assign unused = ^{ureg_req_i.read, ureg_req_i.wdata, in_recs_i, bytes};

`ifndef SYNTHESIS
  initial begin
    assert (Entries <= MaxRanks * MaxBankGroups * MaxBanks);
    assert (CmdRecBytes + CodecCtxBytes <= MaxRecBytes);
  end

  ap_head_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> head_count_q != '0);

  ap_sent_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_sent_q |-> head_valid_q && 32'($countones(sent_valid_q)) == 32'(head_count_q));

  ap_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_q |-> !spare_valid_q);

  ap_sent_above_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_sent_q |-> head_recs_q[0].itime >= $past(out_bound_o));

  ap_waiting_above_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q && !head_sent_q |-> head_recs_q[0].itime >= out_bound_o);

  // the bundle comes packed, with a gap in its first slot only
  for (genvar index = 1; index < Records; index++) begin : g_input_checks
    ap_in_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_recs_i[index].valid |-> in_recs_i[index-1].valid && in_recs_i[index].cls != CLS_GAP);
  end

  ap_first_stage_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_q || (a_live_q == '0 && a_cmds_q == '0 && a_refs_q == '0));

  for (genvar index = 0; index < Records; index++) begin : g_first_stage_checks
    ap_first_stage_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q |-> a_live_q[index] == a_recs_q[index].valid &&
        a_cmds_q[index] == (a_recs_q[index].valid && !a_recs_q[index].gap) &&
        a_refs_q[index] == (a_cmds_q[index] && a_recs_q[index].field == '0 &&
          a_recs_q[index].cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB}));
  end

  ap_spare_behind_front :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> front_valid_q);

  ap_coded_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    format_move && coded_count != '0 |-> coded[0].len != '0 && coded[0].len <= 6'(CmdRecBytes));

  ap_alone_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    format_move && !a_valid_q |-> coded_count == count_t'(1) && !held_next.valid);

  ap_held_below_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q.valid |-> held_q.count != '0 && held_q.count < 5'(RunMembers) &&
      (!due_valid_q || due_q >= held_q.last_itime));

  ap_held_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q.valid |-> held_first == (held_itime < behind_head));

  // the first stage forms the first command's delta against these
  ap_held_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q.valid |-> held_q.last_itime == last_itime_q && held_q.last_ts == last_ts_q);

  ap_held_after_members :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q.valid |-> held_itime >= held_q.last_itime);

  // A load's time is in use three clocks after its record passes the codec,
  // and until then no command stamped after the load may have reached it.
  ap_load_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_i && capture_i && load_i && load_itime_i != '0 |-> behind < load_itime_i ##1 behind < $past(load_itime_i)
      ##1 behind < $past(load_itime_i, 2) ##1 behind < $past(load_itime_i, 3));

  // records taken before a load has entered the queue lie below it
  for (genvar index = 0; index < Records; index++) begin : g_load_order_checks
    ap_load_before_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && capture_i && load_i && load_itime_i != '0 |->
        (!a_live_q[index] || a_recs_q[index].itime < load_itime_i) &&
        (!accept || !source.recs[index].valid || source.recs[index].itime < load_itime_i)
        ##1 (!accept || !source.recs[index].valid || source.recs[index].itime < $past(load_itime_i)));
  end

  // every load is the newest time of the queue in the clock after
  pd_itime_t pending_newest;

  always_comb begin
    pending_newest = '0;
    for (int slot = 0; slot < LoadSlots; slot++) begin
      if (pending_tail[slot]) begin
        pending_newest = wide_q ? upper_q : pending_before_q[slot];
      end
    end
  end

  ap_load_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_i && capture_i && load_q |=> pending_newest == $past(one_less(load_itime_q)));

  ap_wide_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wide_q |-> pending_valid_q[0] && upper_q > pending_before_q[$countones(pending_valid_q)-1]);

  for (genvar slot = 0; slot < LoadSlots; slot++) begin : g_load_checks
    if (slot > 0) begin : g_order
      ap_loads_in_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_valid_q[slot] |-> pending_valid_q[slot-1] &&
          pending_before_q[slot-1] < pending_before_q[slot]);
    end

    ap_load_soon :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_first[slot] && !pending_inside[slot] |->
        pending_soon[slot] == (pending_before_q[slot] < due_step));

    // a last member inside the wide tail keeps the run until the upper end
    ap_load_inside :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_inside[slot] |-> pending_first[slot] && load_first == upper_soon &&
        pending_before_q[slot] < held_q.last_itime && upper_q >= held_q.last_itime);
  end

  ap_behind_not_below_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> behind_head >= head_recs_q[head_count_q-1].itime);

  for (genvar index = 1; index < Coded; index++) begin : g_coded_checks
    ap_coded_short :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      format_move && coded[index].valid && coded[index].cls == CLS_COMMAND |-> coded[index].len <= 6'd13);

    ap_coded_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      format_move && coded[index].valid |-> coded[index-1].valid && coded[index].itime >= coded[index-1].itime);
  end

  for (genvar index = 1; index < Coded; index++) begin : g_checks
    ap_out_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_recs_o[index].valid |-> out_recs_o[index-1].valid);

    ap_out_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_recs_o[index].valid |-> out_recs_o[index].itime >= out_recs_o[index-1].itime);
  end
`endif

endmodule
