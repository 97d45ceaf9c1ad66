module pd_side_queue #(
  parameter pd_pkg::pd_cfg_t Cfg     = pd_pkg::PdDefaultCfg,
  parameter int unsigned     ViolOut = 2
) (
  input  logic                                                        clk_i,
  input  logic                                                        rst_ni,
  input  logic                                                        capture_i,
  input  pd_pkg::pd_viol_t  [Cfg.NumSubch-1:0][   pd_pkg::NumLanes:0] viol_i,
  input  pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                        viol_wm_i,
  input  pd_pkg::pd_rec_t                                             tl_rec_i,
  input  pd_pkg::pd_itime_t                                           now_i,
  input  pd_pkg::pd_ts_t                                              offset_i,
  input  logic                                                        sw_trigger_i,
  input  pd_pkg::pd_rec_t                                             seq_trig_rec_i,
  input  pd_pkg::pd_itime_t                                           seq_trig_bound_i,
  input  pd_pkg::pd_rec_t                                             stats_rec_i,
  input  pd_pkg::pd_itime_t                                           stats_bound_i,
  output logic                                                        stats_ready_o,
  output pd_pkg::pd_rec_t   [Cfg.NumSubch-1:0][          ViolOut-1:0] viol_recs_o,
  output pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                        viol_bound_o,
  input  logic              [Cfg.NumSubch-1:0][$clog2(ViolOut+1)-1:0] viol_take_i,
  output pd_pkg::pd_rec_t                                             trig_rec_o,
  output pd_pkg::pd_itime_t                                           trig_bound_o,
  input  logic                                                        trig_take_i,
  output pd_pkg::pd_rec_t                                             load_rec_o,
  output pd_pkg::pd_itime_t                                           load_bound_o,
  input  logic                                                        load_take_i,
  output logic              [             7:0]                        drop_inc_o,
  output logic                                                        gap_event_o
);

  import pd_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned Events = NumLanes + 1;
  localparam int unsigned EventCountWidth = $clog2(Events + 1);
  localparam int unsigned ViolBytes = 32;
  localparam int unsigned TrigBytes = 16;
  localparam int unsigned HalfWidth = ITimeWidth / 2;
  localparam pd_ts_t TsMask = (Cfg.TsWidth >= TsMaxWidth) ? '1 : ((pd_ts_t'(1) << Cfg.TsWidth) - 1);

  typedef logic [HalfWidth-1:0] half_t;

  // The event carries the earlier command's internal time and its own valid
  // and subchannel fields, which the record does not hold.
  // verilator lint_off UNUSEDSIGNAL
  function automatic pd_rec_t violation_record(pd_viol_t event_in, pd_subch_t subch);
    pd_rec_t rec;
    rec               = '0;
    rec.valid         = 1'b1;
    rec.itime         = event_in.second_itime;
    rec.ts            = event_in.second_ts;
    rec.cls           = CLS_VIOLATION;
    rec.subch         = subch;
    rec.len           = 6'(ViolBytes);
    rec.data[7:0]     = KIND_VIOLATION;
    rec.data[15:8]    = 8'(event_in.rule);
    rec.data[23:16]   = {event_in.rank, event_in.straddle, subch};
    rec.data[31:24]   = {3'b000, event_in.bank, event_in.bg};
    rec.data[95:32]   = event_in.others;
    rec.data[143:96]  = event_in.first_ts[RawTsWidth-1:0];
    rec.data[191:144] = event_in.second_ts[RawTsWidth-1:0];
    rec.data[215:192] = event_in.measured;
    rec.data[239:216] = event_in.programmed;
    rec.data[247:240] = 8'(event_in.first_cmd);
    rec.data[255:248] = 8'(event_in.second_cmd);
    return rec;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // input stage
  // Violation events come from the checker's output register and go to their
  // queues without another register, gated by capture_i of the same clock.
  logic      capture_q;
  logic      load_valid_q;
  pd_rec_t   load_q;
  pd_itime_t now_q;
  logic      trig_a_q;
  pd_ts_t    offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q    <= 1'b0;
      load_valid_q <= 1'b0;
      now_q        <= '0;
      trig_a_q     <= 1'b0;
    end else begin
      capture_q    <= capture_i;
      load_valid_q <= tl_rec_i.valid;
      now_q        <= now_i;
      trig_a_q     <= sw_trigger_i;
    end
  end

  always_ff @(posedge clk_i) begin
    load_q   <= tl_rec_i;
    offset_q <= offset_i;
  end

  // violation records, compacted in index order
  logic [NumSubch-1:0] viol_queue_gap;
  logic [NumSubch-1:0][7:0] viol_queue_drops;

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_viol
    pd_rec_t [Events-1:0] compact;

    always_comb begin
      logic [EventCountWidth-1:0] position;
      compact  = '0;
      position = '0;
      for (int index = 0; index < Events; index++) begin
        if (viol_i[subch][index].valid) begin
          compact[position] = violation_record(viol_i[subch][index], pd_subch_t'(subch));
          position          = position + 1'b1;
        end
      end
    end

    pd_record_queue #(
      .NumIn (Events),
      .NumOut(ViolOut),
      .Depth (Cfg.SideFifoDepth),
      .Source(GAP_VIOLATION),
      .Subch (subch)
    ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .capture_i   (capture_i),
      .in_recs_i   (compact),
      .in_bound_i  (viol_wm_i[subch]),
      .out_recs_o  (viol_recs_o[subch]),
      .out_bound_o (viol_bound_o[subch]),
      .take_i      (viol_take_i[subch]),
      .drop_count_o(viol_queue_drops[subch]),
      .gap_event_o (viol_queue_gap[subch])
    );
  end

  // software trigger, its timestamp summed over two clocks
  logic                    trig_b_q;
  pd_itime_t               trig_b_itime_q;
  logic      [HalfWidth:0] trig_b_low_q;
  half_t                   trig_b_now_high_q;
  half_t                   trig_b_offset_high_q;
  logic                    trig_c_q;
  pd_itime_t               trig_c_itime_q;
  pd_ts_t                  trig_c_ts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_b_q <= 1'b0;
      trig_c_q <= 1'b0;
    end else begin
      trig_b_q <= trig_a_q;
      trig_c_q <= trig_b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    trig_b_itime_q <= now_q;
    trig_b_low_q <= {1'b0, now_q[HalfWidth-1:0]} + {1'b0, offset_q[HalfWidth-1:0]};
    trig_b_now_high_q <= now_q[ITimeWidth-1:HalfWidth];
    trig_b_offset_high_q <= offset_q[ITimeWidth-1:HalfWidth];
    trig_c_itime_q <= trig_b_itime_q;
    trig_c_ts_q          <= {
      trig_b_now_high_q + trig_b_offset_high_q + half_t'(trig_b_low_q[HalfWidth]),
      trig_b_low_q[HalfWidth-1:0]
    } & TsMask;
  end

  pd_rec_t trig_in;

  always_comb begin
    trig_in = '0;
    if (trig_c_q) begin
      trig_in.valid       = 1'b1;
      trig_in.itime       = trig_c_itime_q;
      trig_in.ts          = trig_c_ts_q;
      trig_in.cls         = CLS_TRIGGER;
      trig_in.len         = 6'(TrigBytes);
      trig_in.data[7:0]   = KIND_TRIGGER;
      trig_in.data[79:32] = trig_c_ts_q[RawTsWidth-1:0];
    end
  end

  // The capture flag of the trigger is taken from the clock of the pulse.
  logic trig_capture_b_q;
  logic trig_capture_c_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_capture_b_q <= 1'b0;
      trig_capture_c_q <= 1'b0;
    end else begin
      trig_capture_b_q <= capture_q;
      trig_capture_c_q <= trig_capture_b_q;
    end
  end

  pd_itime_t       trig_in_bound;
  logic      [7:0] trig_drops;
  logic            trig_gap;
  pd_rec_t         sw_rec;
  pd_itime_t       sw_bound;
  logic            sw_take;

  assign trig_in_bound = trig_b_q ? trig_b_itime_q : now_q;

  pd_record_queue #(
    .NumIn (1),
    .NumOut(1),
    .Depth (Cfg.SideFifoDepth),
    .Source(GAP_TRIGGER),
    .Subch (0)
  ) u_trig_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .capture_i   (trig_capture_c_q),
    .in_recs_i   (trig_in),
    .in_bound_i  (trig_in_bound),
    .out_recs_o  (sw_rec),
    .out_bound_o (sw_bound),
    .take_i      (sw_take),
    .drop_count_o(trig_drops),
    .gap_event_o (trig_gap)
  );

  // time-load records, queued as the time base formats them
  pd_rec_t         load_in;
  logic      [7:0] load_drops;
  logic            load_gap;
  pd_rec_t         load_rec;
  pd_itime_t       load_bound;
  logic            load_take;

  always_comb begin
    load_in       = load_q;
    load_in.valid = load_valid_q;
    load_in.cls   = CLS_TIME_LOAD;
    load_in.subch = '0;
  end

  pd_record_queue #(
    .NumIn (1),
    .NumOut(1),
    .Depth (Cfg.SideFifoDepth),
    .Source(GAP_TRIGGER),
    .Subch (0)
  ) u_load_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .capture_i   (capture_q),
    .in_recs_i   (load_in),
    .in_bound_i  (now_q),
    .out_recs_o  (load_rec),
    .out_bound_o (load_bound),
    .take_i      (load_take),
    .drop_count_o(load_drops),
    .gap_event_o (load_gap)
  );

  // sequencer trigger records, sorted as subchannel 0
  logic            seq_valid_q;
  pd_rec_t         seq_q;
  pd_itime_t       seq_bound_q;
  pd_rec_t         seq_in;
  pd_rec_t         seq_rec;
  pd_itime_t       seq_bound;
  logic            seq_take;
  logic      [7:0] seq_drops;
  logic            seq_gap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_valid_q <= 1'b0;
      seq_bound_q <= '0;
    end else begin
      seq_valid_q <= seq_trig_rec_i.valid;
      seq_bound_q <= seq_trig_bound_i;
    end
  end

  always_ff @(posedge clk_i) begin
    seq_q <= seq_trig_rec_i;
  end

  always_comb begin
    seq_in       = seq_q;
    seq_in.valid = seq_valid_q;
    seq_in.cls   = CLS_TRIGGER;
    seq_in.subch = '0;
  end

  pd_record_queue #(
    .NumIn (1),
    .NumOut(1),
    .Depth (Cfg.SideFifoDepth),
    .Source(GAP_TRIGGER),
    .Subch (0)
  ) u_seq_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .capture_i   (capture_q),
    .in_recs_i   (seq_in),
    .in_bound_i  (seq_bound_q),
    .out_recs_o  (seq_rec),
    .out_bound_o (seq_bound),
    .take_i      (seq_take),
    .drop_count_o(seq_drops),
    .gap_event_o (seq_gap)
  );

  // Statistics records wait at the source rather than being lost. Outside
  // capture they are taken and dropped, so the source never stalls there.
  localparam int unsigned StatsDepth = 2;

  pd_rec_t                              stats_in;
  logic                                 stats_push_ready;
  logic                                 stats_shown;
  pd_rec_t                              stats_head;
  logic      [$clog2(StatsDepth+1)-1:0] stats_count;
  pd_rec_t                              stats_rec;
  pd_itime_t                            stats_bound;
  logic                                 stats_take;

  always_comb begin
    stats_in       = stats_rec_i;
    stats_in.cls   = CLS_STATS;
    stats_in.subch = '0;
  end

  pd_fifo #(
    .T    (pd_rec_t),
    .Depth(StatsDepth)
  ) u_stats_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(stats_rec_i.valid && capture_i),
    .push_ready_o(stats_push_ready),
    .push_data_i (stats_in),
    .pop_valid_o (stats_shown),
    .pop_ready_i (stats_take),
    .pop_data_o  (stats_head),
    .count_o     (stats_count)
  );

  logic unused_stats_count;
  assign unused_stats_count = ^stats_count;

  assign stats_ready_o = stats_push_ready || !capture_i;
  assign stats_rec = stats_shown ? stats_head : '0;
  assign stats_bound   = stats_shown ? stats_head.itime
                       : stats_rec_i.valid ? stats_rec_i.itime : stats_bound_i;

  // one leaf for both triggers, one for time loads and statistics
  pd_merge_pair u_trig_pair (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .a_rec_i    (sw_rec),
    .a_bound_i  (sw_bound),
    .a_take_o   (sw_take),
    .b_rec_i    (seq_rec),
    .b_bound_i  (seq_bound),
    .b_take_o   (seq_take),
    .out_rec_o  (trig_rec_o),
    .out_bound_o(trig_bound_o),
    .out_take_i (trig_take_i)
  );

  pd_merge_pair u_load_pair (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .a_rec_i    (load_rec),
    .a_bound_i  (load_bound),
    .a_take_o   (load_take),
    .b_rec_i    (stats_rec),
    .b_bound_i  (stats_bound),
    .b_take_o   (stats_take),
    .out_rec_o  (load_rec_o),
    .out_bound_o(load_bound_o),
    .out_take_i (load_take_i)
  );

  // losses of the clock
  always_comb begin
    drop_inc_o = trig_drops + load_drops + seq_drops;
    for (int subch = 0; subch < NumSubch; subch++) begin
      drop_inc_o = drop_inc_o + viol_queue_drops[subch];
    end
  end

  assign gap_event_o = |viol_queue_gap || trig_gap || load_gap || seq_gap;

`ifndef SYNTHESIS
  initial begin
    assert (ViolOut >= 1 && ViolOut <= Events);
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_viol_checks
    ap_wm_monotone :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> viol_wm_i[subch] >= $past(
      viol_wm_i[subch]
    ));

    for (genvar index = 0; index < Events; index++) begin : g_event
      ap_event_after_wm :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        1'b1 |=> !viol_i[subch][index].valid || viol_i[subch][index].second_itime >= $past(
        viol_wm_i[subch]
      ));

      ap_event_subch :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        viol_i[subch][index].valid |-> viol_i[subch][index].subch == pd_subch_t'(subch));

      for (genvar later = index + 1; later < Events; later++) begin : g_later
        ap_events_ordered :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          viol_i[subch][index].valid && viol_i[subch][later].valid
          |-> viol_i[subch][later].second_itime >= viol_i[subch][index].second_itime);
      end
    end
  end

  ap_stats_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stats_rec_i.valid && !stats_ready_o |=> stats_rec_i.valid && $stable(
    stats_rec_i
  ));

  ap_stats_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stats_rec_i.valid && stats_ready_o |=> !stats_rec_i.valid || stats_rec_i.itime >= $past(
    stats_rec_i.itime
  ));

  ap_stats_after_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> !stats_rec_i.valid || stats_rec_i.itime >= $past(
    stats_bound_i
  ));

  ap_stats_bound_monotone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> stats_bound_i >= $past(
    stats_bound_i
  ));

  ap_seq_after_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> !seq_trig_rec_i.valid || seq_trig_rec_i.itime >= $past(
    seq_trig_bound_i
  ));

  // the queue is taken as sorted
  pd_itime_t seq_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_last_q <= '0;
    end else if (seq_trig_rec_i.valid) begin
      seq_last_q <= seq_trig_rec_i.itime;
    end
  end

  ap_seq_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_trig_rec_i.valid |-> seq_trig_rec_i.itime >= seq_last_q);

  ap_seq_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_trig_rec_i.valid |-> seq_trig_rec_i.cls == CLS_TRIGGER);

  ap_stats_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stats_rec_i.valid |-> stats_rec_i.cls == CLS_STATS);

  ap_now_monotone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> now_i >= $past(now_i));

  ap_load_after_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> !tl_rec_i.valid || tl_rec_i.itime >= $past(
    now_i
  ));
`endif

endmodule
