module pd_record_queue #(
  parameter  int unsigned         NumIn     = 6,
  parameter  int unsigned         NumOut    = 2,
  parameter  int unsigned         Depth     = 16,
  parameter  pd_pkg::pd_gap_src_e Source    = pd_pkg::GAP_VIOLATION,
  parameter  int unsigned         Subch     = 0,
  // sends from a register against credits (credit_i) rather than showing
  // its head to a take (take_i)
  parameter  bit                  Push      = 1'b0,
  localparam int unsigned         TakeWidth = $clog2(NumOut + 1)
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              capture_i,
  input  pd_pkg::pd_rec_t   [    NumIn-1:0] in_recs_i,
  input  pd_pkg::pd_itime_t                 in_bound_i,
  output pd_pkg::pd_rec_t   [   NumOut-1:0] out_recs_o,
  output pd_pkg::pd_itime_t                 out_bound_o,
  input  logic              [TakeWidth-1:0] take_i,
  input  logic              [TakeWidth-1:0] credit_i,
  output logic              [          7:0] drop_count_o,
  output logic                              gap_event_o
);

  import pd_pkg::*;

  // one bank per push slot of a clock, the gap record included
  localparam int unsigned BankBits = $clog2(NumIn + 1);
  localparam int unsigned Banks = 1 << BankBits;
  localparam int unsigned BankDepth = Depth / Banks;
  localparam int unsigned Slots = NumIn + 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned InCountWidth = $clog2(NumIn + 1);

  // A stored record fills whole 32-bit words, so that simulators copy it word
  // by word. The spare bits are constant and synthesis removes them.
  localparam int unsigned SpareWidth = 32 - $bits(pd_rec_t) % 32;

  typedef struct packed {
    logic [SpareWidth-1:0] spare;
    pd_rec_t               rec;
  } stored_t;

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [InCountWidth-1:0] in_count_t;

  logic      [CountWidth-1:0] count_q;
  bank_t                      write_bank_q;
  bank_t                      read_bank_q;

  // arriving records
  in_count_t                  in_count;
  logic      [RawTsWidth-1:0] in_last_ts;

  always_comb begin
    in_count   = '0;
    in_last_ts = in_recs_i[0].ts[RawTsWidth-1:0];
    for (int index = 0; index < NumIn; index++) begin
      if (capture_i && in_recs_i[index].valid) begin
        in_count   = in_count_t'(index + 1);
        in_last_ts = in_recs_i[index].ts[RawTsWidth-1:0];
      end
    end
  end

  // room, gap first, then as many records as fit
  logic      gap_pending;
  logic      gap_split;
  logic      gap_take;
  pd_itime_t gap_first;
  pd_rec_t   gap_rec;
  count_t    room;
  count_t    room_after_gap;
  in_count_t accepted;
  in_count_t lost;
  logic      gap_add;

  assign room           = count_t'(Depth) - count_q;
  assign gap_take       = capture_i && gap_pending && room != '0;
  assign room_after_gap = room - count_t'(gap_take);

  always_comb begin
    if (gap_pending && (!gap_take || gap_split)) begin
      accepted = '0;
    end else if (count_t'(in_count) > room_after_gap) begin
      accepted = in_count_t'(room_after_gap);
    end else begin
      accepted = in_count;
    end
  end

  assign lost    = in_count - accepted;
  assign gap_add = lost != '0;

  // the first record that did not fit
  pd_itime_t first_lost_itime;
  pd_ts_t    first_lost_ts;

  always_comb begin
    first_lost_itime = in_recs_i[0].itime;
    first_lost_ts    = in_recs_i[0].ts;
    for (int index = 1; index < NumIn; index++) begin
      if (in_count_t'(index) == accepted) begin
        first_lost_itime = in_recs_i[index].itime;
        first_lost_ts    = in_recs_i[index].ts;
      end
    end
  end

  pd_gap_tracker #(
    .Source  (Source),
    .Subch   (Subch),
    .AddWidth(InCountWidth)
  ) u_gap (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (!capture_i),
    .add_i            (gap_add),
    .add_count_i      (lost),
    .add_first_itime_i(first_lost_itime),
    .add_first_ts_i   (first_lost_ts),
    .add_last_ts_i    (in_last_ts),
    .take_i           (gap_take),
    .pending_o        (gap_pending),
    .split_o          (gap_split),
    .first_itime_o    (gap_first),
    .rec_o            (gap_rec)
  );

  // push slots in queue order
  pd_rec_t [Slots-1:0] slot_rec;
  logic    [BankBits:0] push_count;

  always_comb begin
    slot_rec = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (gap_take) begin
        if (slot == 0) begin
          slot_rec[slot] = gap_rec;
        end else if (in_count_t'(slot - 1) < accepted) begin
          slot_rec[slot] = in_recs_i[slot-1];
        end
      end else if (slot < NumIn && in_count_t'(slot) < accepted) begin
        slot_rec[slot] = in_recs_i[slot];
      end
    end
  end

  assign push_count = (BankBits + 1)'(gap_take) + (BankBits + 1)'(accepted);

  // records that leave at once are not queued
  logic    [TakeWidth-1:0] take;
  logic    [TakeWidth-1:0] from_slots;
  pd_rec_t [    Slots-1:0] queued_rec;
  logic    [   BankBits:0] queued_count;

  always_comb begin
    queued_rec = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      for (int skip = 0; skip <= NumOut; skip++) begin
        if (TakeWidth'(skip) == from_slots && slot + skip < Slots) begin
          queued_rec[slot] = slot_rec[slot+skip];
        end
      end
    end
  end

  assign queued_count = push_count - (BankBits + 1)'(from_slots);

  // banks
  logic    [Banks-1:0] bank_push;
  logic    [Banks-1:0] bank_pop;
  logic    [Banks-1:0] bank_push_ready;
  logic    [Banks-1:0] bank_pop_valid;
  stored_t [Banks-1:0] bank_push_rec;
  stored_t [Banks-1:0] bank_head;
  logic    [Banks-1:0][$clog2(BankDepth+1)-1:0] bank_count;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_t offset;
      offset              = bank_t'(bank) - write_bank_q;
      bank_push[bank]     = (BankBits + 1)'(offset) < queued_count;
      bank_push_rec[bank] = '{spare: '0, rec: (int'(offset) < Slots) ? queued_rec[offset] : '0};
      offset              = bank_t'(bank) - read_bank_q;
      bank_pop[bank]      = (BankBits + 1)'(offset) < (BankBits + 1)'(take);
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    pd_fifo #(
      .T    (stored_t),
      .Depth(BankDepth)
    ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(bank_push[bank]),
      .push_ready_o(bank_push_ready[bank]),
      .push_data_i (bank_push_rec[bank]),
      .pop_valid_o (bank_pop_valid[bank]),
      .pop_ready_i (bank_pop[bank]),
      .pop_data_o  (bank_head[bank]),
      .count_o     (bank_count[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      write_bank_q <= '0;
      read_bank_q  <= '0;
    end else begin
      count_q      <= count_q + count_t'(queued_count) - count_t'(take);
      write_bank_q <= write_bank_q + bank_t'(queued_count);
      read_bank_q  <= read_bank_q + bank_t'(take);
    end
  end

  // queued records, oldest first
  pd_rec_t [NumOut-1:0] shown;

  always_comb begin
    for (int index = 0; index < NumOut; index++) begin
      shown[index] = '0;
      if (count_t'(index) < count_q) begin
        shown[index] = bank_head[read_bank_q+bank_t'(index)].rec;
      end
    end
  end

  if (Push) begin : g_push
    // Output register, sent for one clock. It takes the queued records and
    // then those arriving in the clock, so an empty queue adds no clock.
    localparam int unsigned Credits = 2 * NumOut;

    logic    [$clog2(Credits+1)-1:0] credits;
    logic                          credits_enough;
    logic    [         NumOut-1:0] out_valid_q;
    pd_rec_t [         NumOut-1:0] out_recs_q;
    pd_rec_t [         NumOut-1:0] candidate;
    logic    [      TakeWidth-1:0] send;
    logic    [      TakeWidth-1:0] sent;
    pd_itime_t                     bound;
    pd_itime_t                     bound_q;

    always_comb begin
      sent = '0;
      for (int index = 0; index < NumOut; index++) begin
        if (out_valid_q[index]) begin
          sent = TakeWidth'(index + 1);
        end
      end
    end

    pd_credit_count #(
      .Depth      (Credits),
      .SendWidth  (TakeWidth),
      .ReturnWidth(TakeWidth)
    ) u_credits (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sent_i  (sent),
      .return_i(credit_i),
      .avail_o (credits),
      .enough_o(credits_enough)
    );

    always_comb begin
      logic [CountWidth:0] ready_count;
      ready_count = (CountWidth + 1)'(count_q) + (CountWidth + 1)'(push_count);
      send        = TakeWidth'(NumOut);
      if (32'(credits) < 32'(send)) begin
        send = TakeWidth'(credits);
      end
      if (32'(ready_count) < 32'(send)) begin
        send = TakeWidth'(ready_count);
      end
      take       = (count_t'(send) < count_q) ? send : TakeWidth'(count_q);
      from_slots = send - take;
      for (int index = 0; index < NumOut; index++) begin
        candidate[index] = shown[index];
        if (count_t'(index) >= count_q) begin
          candidate[index] = slot_rec[32'(index)-32'(count_q)];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= '0;
        bound_q     <= '0;
      end else begin
        for (int index = 0; index < NumOut; index++) begin
          out_valid_q[index] <= TakeWidth'(index) < send;
        end
        bound_q <= bound;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int index = 0; index < NumOut; index++) begin
        if (TakeWidth'(index) < send) begin
          out_recs_q[index] <= candidate[index];
        end
      end
    end

    always_comb begin
      for (int index = 0; index < NumOut; index++) begin
        out_recs_o[index]       = out_recs_q[index];
        out_recs_o[index].valid = out_valid_q[index];
      end
    end

    // on what is sent in this clock or later, registered
    always_comb begin
      if (out_valid_q[0]) begin
        bound = out_recs_q[0].itime;
      end else if (count_q != '0) begin
        bound = shown[0].itime;
      end else if (gap_pending) begin
        bound = gap_first;
      end else if (in_count != '0) begin
        bound = in_recs_i[0].itime;
      end else begin
        bound = in_bound_i;
      end
    end

    assign out_bound_o = bound_q;

    logic unused_take;
    assign unused_take = ^{take_i, credits_enough};

`ifndef SYNTHESIS
    ap_sent_above_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q[0] |-> out_recs_q[0].itime >= bound_q);

    for (genvar index = 1; index < NumOut; index++) begin : g_sent_checks
      ap_sent_packed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_q[index] |-> out_valid_q[index-1]);
    end
`endif
  end else begin : g_take
    assign take       = take_i;
    assign from_slots = '0;
    assign out_recs_o = shown;

    always_comb begin
      if (count_q > count_t'(NumOut)) begin
        out_bound_o = out_recs_o[NumOut-1].itime;
      end else if (gap_pending) begin
        out_bound_o = gap_first;
      end else if (in_count != '0) begin
        out_bound_o = in_recs_i[0].itime;
      end else begin
        out_bound_o = in_bound_i;
      end
    end

    logic unused_credit;
    assign unused_credit = ^credit_i;
  end

  assign drop_count_o = 8'(lost);
  assign gap_event_o  = gap_take;

`ifndef SYNTHESIS
  initial begin
    assert (Depth % Banks == 0 && BankDepth >= 1);
    assert (NumOut <= Banks);
  end

  int unsigned bank_total;

  always_comb begin
    bank_total = 0;
    for (int bank = 0; bank < Banks; bank++) begin
      bank_total += int'(bank_count[bank]);
    end
  end

  ap_banks_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_total == int'(count_q));

  ap_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth));

  ap_take_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_t'(take) <= count_q);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_checks
    ap_push_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_push[bank] |-> bank_push_ready[bank]);

    ap_pop_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_pop[bank] |-> bank_pop_valid[bank]);
  end

  for (genvar index = 0; index < NumOut; index++) begin : g_out_checks
    ap_shown_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_t'(index) < count_q |-> shown[index].valid);

    if (index > 0) begin : g_order
      ap_shown_ordered :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_recs_o[index].valid |-> out_recs_o[index].itime >= out_recs_o[index-1].itime);
    end
  end

  for (genvar index = 1; index < NumIn; index++) begin : g_in_checks
    ap_in_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_recs_i[index].valid |-> in_recs_i[index-1].valid);

    ap_in_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_recs_i[index].valid |-> in_recs_i[index].itime >= in_recs_i[index-1].itime);
  end

  // arrivals keep their order across clocks too
  pd_itime_t last_in_q;
  logic      last_in_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_in_valid_q <= 1'b0;
      last_in_q       <= '0;
    end else if (in_count != '0) begin
      last_in_valid_q <= 1'b1;
      last_in_q       <= in_recs_i[in_count-1'b1].itime;
    end
  end

  ap_in_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_count != '0 && last_in_valid_q |-> in_recs_i[0].itime >= last_in_q);

  ap_in_after_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> !(capture_i && in_recs_i[0].valid) || in_recs_i[0].itime >= $past(
      in_bound_i
  ));

  ap_bound_monotone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> in_bound_i >= $past(in_bound_i));

  // every arriving record is queued or counted
  longint unsigned arrived_total;
  longint unsigned queued_total;
  longint unsigned lost_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_total <= 0;
      queued_total  <= 0;
      lost_total    <= 0;
    end else begin
      arrived_total <= arrived_total + longint'(in_count);
      queued_total  <= queued_total + longint'(accepted);
      lost_total    <= lost_total + longint'(lost);
    end
  end

  ap_records_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arrived_total == queued_total + lost_total);
`endif

endmodule
