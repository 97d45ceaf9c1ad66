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
  input  pd_pkg::pd_ts_t                                              stamp_ts_i,
  input  logic                                                        sw_trigger_i,
  input  pd_pkg::pd_rec_t                                             seq_trig_rec_i,
  input  pd_pkg::pd_itime_t                                           seq_trig_bound_i,
  input  pd_pkg::pd_rec_t                                             stats_rec_i,
  input  pd_pkg::pd_itime_t                                           stats_bound_i,
  output logic                                                        stats_ready_o,
  input  pd_pkg::pd_rec_t   [Cfg.NumSubch-1:0]                        skid_recs_i,
  input  pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                        skid_bound_i,
  output logic              [Cfg.NumSubch-1:0]                        skid_credit_o,
  output pd_pkg::pd_rec_t   [Cfg.NumSubch-1:0][          ViolOut-1:0] viol_recs_o,
  output pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                        viol_bound_o,
  input  logic              [Cfg.NumSubch-1:0][$clog2(ViolOut+1)-1:0] viol_credit_i,
  output pd_pkg::pd_rec_t                                             side_rec_o,
  output pd_pkg::pd_itime_t                                           side_bound_o,
  input  logic                                                        side_credit_i,
  output logic              [             7:0]                        drop_inc_o,
  output logic                                                        gap_event_o
);

  import pd_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned LateLeaves = 1 << $clog2(NumSubch);
  localparam int unsigned SkidDepth = 3;
  localparam int unsigned SideCredits = 2;
  localparam int unsigned Events = NumLanes + 1;
  localparam int unsigned EventCountWidth = $clog2(Events + 1);
  localparam int unsigned ViolBytes = 32;
  localparam int unsigned TrigBytes = 16;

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
  // Capture is judged by stamp. capture_i first reads high two clocks after
  // the access clock of the starting write, so a record stamped in clock p
  // belongs to the capture exactly when capture_i is high in clock p + 2.
  // Every queue is gated by capture_i of the clock in which its record
  // enters. Time loads and software triggers are timed to enter in clock
  // p + 2 or to carry that clock's flag, and violations and sequencer
  // records arrive later than that. Records stamped before the start that
  // still enter are dropped by the packer.
  logic      load_valid_q;
  pd_rec_t   load_q;
  pd_itime_t now_q;
  logic      trig_a_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      now_q        <= '0;
      trig_a_q     <= 1'b0;
    end else begin
      load_valid_q <= tl_rec_i.valid;
      now_q        <= now_i;
      trig_a_q     <= sw_trigger_i;
    end
  end

  always_ff @(posedge clk_i) begin
    load_q <= tl_rec_i;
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
      .Subch (subch),
      .Push  (1'b1)
    ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .capture_i   (capture_i),
      .in_recs_i   (compact),
      .in_bound_i  (viol_wm_i[subch]),
      .out_recs_o  (viol_recs_o[subch]),
      .out_bound_o (viol_bound_o[subch]),
      .take_i      ('0),
      .credit_i    (viol_credit_i[subch]),
      .drop_count_o(viol_queue_drops[subch]),
      .gap_event_o (viol_queue_gap[subch])
    );
  end

  // Software trigger. In the clock after the pulse the time base's stamp
  // register holds phase 0 of the pulse's clock, with a load in that clock
  // already applied, so the timestamp needs no sum.
  logic      trig_b_q;
  pd_itime_t trig_b_itime_q;
  pd_ts_t    trig_b_ts_q;
  logic      trig_c_q;
  pd_itime_t trig_c_itime_q;
  pd_ts_t    trig_c_ts_q;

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
    trig_b_ts_q    <= stamp_ts_i;
    trig_c_itime_q <= trig_b_itime_q;
    trig_c_ts_q    <= trig_b_ts_q;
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

  // the trigger's capture flag, from the second clock after the pulse
  logic trig_capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_capture_q <= 1'b0;
    end else begin
      trig_capture_q <= capture_i;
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
    .capture_i   (trig_capture_q),
    .in_recs_i   (trig_in),
    .in_bound_i  (trig_in_bound),
    .out_recs_o  (sw_rec),
    .out_bound_o (sw_bound),
    .take_i      (sw_take),
    .credit_i    ('0),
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
    .capture_i   (capture_i),
    .in_recs_i   (load_in),
    .in_bound_i  (now_q),
    .out_recs_o  (load_rec),
    .out_bound_o (load_bound),
    .take_i      (load_take),
    .credit_i    ('0),
    .drop_count_o(load_drops),
    .gap_event_o (load_gap)
  );

  // Sequencer trigger records, sorted as subchannel 0. The side stream's
  // bound leaves the sequencer's own bound out, because the side leaf takes
  // it straight from the sequencer's register, so only a shown or arriving
  // record holds it. Both bounds of an empty queue are formed here without
  // the capture flag, to keep that input port off the picks of the pairs. A
  // record dropped outside capture then holds them for its own clock only.
  // An empty queue has no gap pending, because a gap waits only behind a
  // full queue.
  pd_rec_t         seq_in;
  pd_rec_t         seq_rec;
  pd_itime_t       seq_held;
  pd_itime_t       seq_bound;
  pd_itime_t       seq_queue_bound;
  logic            seq_take;
  logic      [7:0] seq_drops;
  logic            seq_gap;

  always_comb begin
    seq_in       = seq_trig_rec_i;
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
    .capture_i   (capture_i),
    .in_recs_i   (seq_in),
    .in_bound_i  (seq_trig_bound_i),
    .out_recs_o  (seq_rec),
    .out_bound_o (seq_queue_bound),
    .take_i      (seq_take),
    .credit_i    ('0),
    .drop_count_o(seq_drops),
    .gap_event_o (seq_gap)
  );

  assign seq_held  = seq_trig_rec_i.valid ? seq_trig_rec_i.itime : '1;
  assign seq_bound = seq_trig_rec_i.valid ? seq_trig_rec_i.itime : seq_trig_bound_i;

  logic unused_seq_bound;
  assign unused_seq_bound = ^seq_queue_bound;

  // Statistics records wait at the source rather than being lost. The ready
  // is a register that promises room for one record whatever capture does
  // next, and a record that moves outside capture is dropped.
  //
  // A dump offers a record every clock, and each waits about five clocks in
  // the pairs for the skid gaps' bounds. The wait FIFO covers that and the
  // ready's round trip. Its head moves into the two-entry FIFO that the pair
  // reads on that FIFO's registered room, so no take reaches the wait FIFO.
  localparam int unsigned StatsWaitDepth = 8;
  localparam int unsigned StatsDepth = 2;
  localparam int unsigned StatsWaitWidth = $clog2(StatsWaitDepth + 1);

  pd_rec_t                       stats_in;
  logic                          stats_push;
  logic                          stats_wait_ready;
  logic                          stats_waiting;
  pd_rec_t                       stats_wait_head;
  logic     [StatsWaitWidth-1:0] stats_wait_count;
  logic     [StatsWaitWidth-1:0] stats_wait_count_next;
  logic                          stats_move;
  logic                          stats_push_ready;
  logic                          stats_shown;
  pd_rec_t                       stats_head;
  logic     [$clog2(StatsDepth+1)-1:0] stats_count;
  pd_rec_t                       stats_rec;
  pd_itime_t                     stats_bound;
  logic                          stats_take;
  logic                          stats_ready_q;

  always_comb begin
    stats_in       = stats_rec_i;
    stats_in.cls   = CLS_STATS;
    stats_in.subch = '0;
  end

  pd_fifo #(
    .T    (pd_rec_t),
    .Depth(StatsWaitDepth)
  ) u_stats_wait (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(stats_push),
    .push_ready_o(stats_wait_ready),
    .push_data_i (stats_in),
    .pop_valid_o (stats_waiting),
    .pop_ready_i (stats_move),
    .pop_data_o  (stats_wait_head),
    .count_o     (stats_wait_count)
  );

  pd_fifo #(
    .T    (pd_rec_t),
    .Depth(StatsDepth)
  ) u_stats_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(stats_move),
    .push_ready_o(stats_push_ready),
    .push_data_i (stats_wait_head),
    .pop_valid_o (stats_shown),
    .pop_ready_i (stats_take),
    .pop_data_o  (stats_head),
    .count_o     (stats_count)
  );

  assign stats_push            = stats_rec_i.valid && stats_ready_q && capture_i;
  assign stats_move            = stats_waiting && stats_push_ready;
  assign stats_wait_count_next = stats_wait_count + StatsWaitWidth'(stats_push)
                               - StatsWaitWidth'(stats_move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_ready_q <= 1'b0;
    end else begin
      stats_ready_q <= 32'(stats_wait_count_next) < StatsWaitDepth;
    end
  end

  logic unused_stats_count;
  assign unused_stats_count = ^stats_count;

  assign stats_ready_o = stats_ready_q;
  assign stats_rec     = stats_shown ? stats_head : '0;
  assign stats_bound   = stats_shown ? stats_head.itime
                       : stats_waiting ? stats_wait_head.itime
                       : stats_rec_i.valid ? stats_rec_i.itime : stats_bound_i;

  // One pair for both triggers, one for time loads and statistics. Their
  // bounds run near the present, so the two streams are joined early and
  // wait in the early pair's FIFO for the skid gaps.
  pd_rec_t   trig_rec;
  pd_itime_t trig_bound;
  logic      trig_take;
  pd_rec_t   loads_rec;
  pd_itime_t loads_bound;
  logic      loads_take;

  pd_merge_pair u_trig_pair (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .a_rec_i    (sw_rec),
    .a_bound_i  (sw_bound),
    .a_take_o   (sw_take),
    .b_rec_i    (seq_rec),
    .b_bound_i  (seq_bound),
    .b_take_o   (seq_take),
    .out_rec_o  (trig_rec),
    .out_bound_o(trig_bound),
    .out_take_i (trig_take)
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
    .out_rec_o  (loads_rec),
    .out_bound_o(loads_bound),
    .out_take_i (loads_take)
  );

  // The loads' bound is read from a register. It runs well ahead of the
  // skid gaps' bounds, so the clock it loses holds nothing back.
  pd_itime_t loads_bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_bound_q <= '0;
    end else begin
      loads_bound_q <= loads_bound;
    end
  end

  pd_rec_t   early_rec;
  pd_itime_t early_bound;
  logic      early_take;

  pd_merge_pair u_early_pair (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .a_rec_i    (trig_rec),
    .a_bound_i  (trig_bound),
    .a_take_o   (trig_take),
    .b_rec_i    (loads_rec),
    .b_bound_i  (loads_bound_q),
    .b_take_o   (loads_take),
    .out_rec_o  (early_rec),
    .out_bound_o(early_bound),
    .out_take_i (early_take)
  );

  // Skid gaps of each subchannel, pushed by the trace FIFOs against credits
  // into queues of their own.
  pd_rec_t   [NumSubch-1:0] skid_rec;
  pd_itime_t [NumSubch-1:0] skid_bound;
  logic      [NumSubch-1:0] skid_take;

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_skid
    logic                           shown;
    pd_rec_t                        head;
    logic [$clog2(SkidDepth+1)-1:0] count;
    logic                           push_ready;

    pd_fifo #(
      .T    (pd_rec_t),
      .Depth(SkidDepth)
    ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(skid_recs_i[subch].valid),
      .push_ready_o(push_ready),
      .push_data_i (skid_recs_i[subch]),
      .pop_valid_o (shown),
      .pop_ready_i (skid_take[subch]),
      .pop_data_o  (head),
      .count_o     (count)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        skid_credit_o[subch] <= 1'b0;
      end else begin
        skid_credit_o[subch] <= shown && skid_take[subch];
      end
    end

    assign skid_rec[subch]   = shown ? head : '0;
    assign skid_bound[subch] = shown ? head.itime : skid_bound_i[subch];

    logic unused_count;
    assign unused_count = ^count;

`ifndef SYNTHESIS
    ap_skid_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      skid_recs_i[subch].valid |-> push_ready);

    ap_skid_above_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      skid_recs_i[subch].valid |-> skid_recs_i[subch].itime >= skid_bound_i[subch]);
`endif
  end

  // The skid gaps of every subchannel are merged in pairs into one late
  // stream, which is the skid queue itself with one subchannel. A pair reads
  // its inputs' bounds from registers, except at the skid queues, whose
  // bounds come from the trace FIFOs' registers. The skid gaps' bounds trail
  // the commands by the checker's delay, so a register more there would
  // hold back the violation records.
  pd_rec_t   late_rec     [2*LateLeaves];
  pd_itime_t late_bound   [2*LateLeaves];
  pd_itime_t late_bound_q [2*LateLeaves];
  logic      late_take    [2*LateLeaves];

  for (genvar stream = 0; stream < LateLeaves; stream++) begin : g_late_source
    if (stream < NumSubch) begin : g_gap
      assign late_rec[LateLeaves+stream]   = skid_rec[stream];
      assign late_bound[LateLeaves+stream] = skid_bound[stream];
      assign skid_take[stream]             = late_take[LateLeaves+stream];
    end else begin : g_empty
      assign late_rec[LateLeaves+stream]   = '0;
      assign late_bound[LateLeaves+stream] = '1;

      logic unused_take;
      assign unused_take = late_take[LateLeaves+stream];
    end
  end

  assign late_rec[0]   = '0;
  assign late_bound[0] = '0;
  assign late_take[0]  = 1'b0;

  function automatic bit bound_registered(int unsigned stream);
    return stream > 1 && !(stream >= LateLeaves && stream - LateLeaves < NumSubch);
  endfunction

  // A pair with no source below it is left out, because its FIFO would never
  // be written and synthesis refuses registers that hold only their power-up
  // value.
  function automatic bit late_used(int unsigned node);
    int unsigned leaf;
    leaf = node;
    for (int level = 0; level < 32; level++) begin
      if (leaf < LateLeaves) leaf = 2 * leaf;
    end
    return leaf < LateLeaves + NumSubch;
  endfunction

  for (genvar stream = 1; stream < LateLeaves; stream++) begin : g_late
    if (late_used(stream)) begin : g_pair
      pd_rec_t   out_rec;
      pd_itime_t out_bound;

      pd_merge_pair u_pair (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .a_rec_i    (late_rec[2*stream]),
        .a_bound_i  (bound_registered(2 * stream) ? late_bound_q[2*stream] : late_bound[2*stream]),
        .a_take_o   (late_take[2*stream]),
        .b_rec_i    (late_rec[2*stream+1]),
        .b_bound_i  (bound_registered(2 * stream + 1) ? late_bound_q[2*stream+1]
                                                       : late_bound[2*stream+1]),
        .b_take_o   (late_take[2*stream+1]),
        .out_rec_o  (out_rec),
        .out_bound_o(out_bound),
        .out_take_i (late_take[stream])
      );

      assign late_rec[stream]   = out_rec;
      assign late_bound[stream] = out_bound;
    end else begin : g_none
      assign late_rec[stream]      = '0;
      assign late_bound[stream]    = '1;
      assign late_take[2*stream]   = 1'b0;
      assign late_take[2*stream+1] = 1'b0;

      logic unused_take;
      assign unused_take = late_take[stream];
    end
  end

  // A registered bound is a clock old, so it is lower than the live one and
  // still below every record to come.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stream = 0; stream < 2 * LateLeaves; stream++) begin
        late_bound_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < 2 * LateLeaves; stream++) begin
        late_bound_q[stream] <= late_bound[stream];
      end
    end
  end

  // The late stream's bound is formed apart from the pairs, whose own bounds
  // lose a clock at every level. A pair's shown record is the lowest of its
  // subtree, so a node's value is that record, else the lower of its
  // children's values. Two levels are taken in one clock, with the cross
  // compares of both levels side by side, and only every second level is
  // registered. A registered value is a clock older than the shown records
  // above it, and a record that moved up in that clock was still below it,
  // so the value stays under every record in flight.
  localparam int unsigned LateLevels = $clog2(LateLeaves);

  function automatic int unsigned depth_of(int unsigned node);
    return $clog2(node + 1) - 1;
  endfunction

  function automatic pd_itime_t lowest_of_two_levels(logic head_valid, pd_itime_t head,
                                                     logic [1:0] child_valid,
                                                     pd_itime_t [1:0] child_head,
                                                     pd_itime_t [3:0] grand);
    pd_itime_t [1:0][2:0] side;
    logic      [1:0][2:0] select;
    logic      [2:0][2:0] left_low;
    logic                 left_wins;
    pd_itime_t            result;

    for (int half = 0; half < 2; half++) begin
      side[half][0]   = child_head[half];
      side[half][1]   = grand[2*half];
      side[half][2]   = grand[2*half+1];
      select[half][0] = child_valid[half];
      select[half][1] = !child_valid[half] && grand[2*half] <= grand[2*half+1];
      select[half][2] = !child_valid[half] && grand[2*half] > grand[2*half+1];
    end

    // cross compares, all in parallel
    for (int left = 0; left < 3; left++) begin
      for (int right = 0; right < 3; right++) begin
        left_low[left][right] = side[0][left] <= side[1][right];
      end
    end

    left_wins = 1'b0;
    for (int left = 0; left < 3; left++) begin
      for (int right = 0; right < 3; right++) begin
        left_wins |= select[0][left] && select[1][right] && left_low[left][right];
      end
    end

    result = head_valid ? head : '0;
    for (int half = 0; half < 2; half++) begin
      for (int index = 0; index < 3; index++) begin
        if (!head_valid && select[half][index] && (left_wins == (half == 0))) begin
          result |= side[half][index];
        end
      end
    end
    return result;
  endfunction

  pd_itime_t late_value[2*LateLeaves];

  for (genvar stream = LateLeaves; stream < 2 * LateLeaves; stream++) begin : g_late_leaf_value
    assign late_value[stream] = bound_registered(stream) ? late_bound_q[stream] : late_bound[stream];
  end

  assign late_value[0] = '0;

  for (genvar node = 1; node < LateLeaves; node++) begin : g_late_value
    if ((LateLevels - depth_of(node)) % 2 == 1) begin : g_one
      // one level at the root of an odd number, none below it
      if (node == 1) begin : g_root
        assign late_value[node] = late_rec[node].valid ? late_rec[node].itime
                                : lower(late_value[2*node], late_value[2*node+1]);
      end
    end else begin : g_two
      pd_itime_t value;

      assign value = lowest_of_two_levels(
          late_rec[node].valid,
          late_rec[node].itime,
          {late_rec[2*node+1].valid, late_rec[2*node].valid},
          {late_rec[2*node+1].itime, late_rec[2*node].itime},
          {late_value[4*node+3], late_value[4*node+2], late_value[4*node+1], late_value[4*node]}
      );

      if (node == 1) begin : g_root
        assign late_value[node] = value;
      end else begin : g_registered
        pd_itime_t value_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            value_q <= '0;
          end else begin
            value_q <= value;
          end
        end

        assign late_value[node] = value_q;
      end
    end
  end

  pd_itime_t late_held;

  assign late_held = late_value[1];

  // Parts of late_held while the late root shows no record, each with its
  // valid. The final pick compares against them one by one.
  localparam int unsigned LateCut = (LateLevels == 0) ? 1 : ((LateLevels % 2 == 1) ? 2 : 6);

  logic      [LateCut-1:0] late_cut_valid;
  pd_itime_t [LateCut-1:0] late_cut;

  if (LateLevels == 0) begin : g_cut_leaf
    assign late_cut_valid = 1'b1;
    assign late_cut[0]    = late_bound[1];
  end else if (LateLevels % 2 == 1) begin : g_cut_one
    assign late_cut_valid = '1;
    assign late_cut[0]    = late_value[2];
    assign late_cut[1]    = late_value[3];
  end else begin : g_cut_two
    for (genvar half = 0; half < 2; half++) begin : g_half
      assign late_cut_valid[3*half]   = late_rec[2+half].valid;
      assign late_cut[3*half]         = late_rec[2+half].itime;
      assign late_cut_valid[3*half+1] = !late_rec[2+half].valid;
      assign late_cut[3*half+1]       = late_value[4+2*half];
      assign late_cut_valid[3*half+2] = !late_rec[2+half].valid;
      assign late_cut[3*half+2]       = late_value[5+2*half];
    end
  end

  function automatic pd_itime_t low_of(logic valid, pd_itime_t itime, pd_itime_t bound);
    return valid ? itime : bound;
  endfunction

  function automatic pd_itime_t lower(pd_itime_t a, pd_itime_t b);
    return (a < b) ? a : b;
  endfunction

  // parts of the early pair's bound while its FIFO shows no record
  pd_itime_t [2:0] early_cut;

  assign early_cut[0] = trig_rec.valid ? trig_rec.itime : low_of(sw_rec.valid, sw_rec.itime, sw_bound);
  assign early_cut[1] = trig_rec.valid ? trig_rec.itime : low_of(seq_rec.valid, seq_rec.itime, seq_bound);
  assign early_cut[2] = low_of(loads_rec.valid, loads_rec.itime, loads_bound_q);

  // Final pick, from the early FIFO's head or the late root's head straight
  // into the side register, ties to the early head. A head is compared with
  // each part of the other side's bound in parallel, so the pick is one
  // compare from the registers and from the skid bounds' ports.
  localparam int unsigned TagWidth = $bits(pd_class_e) + $bits(pd_subch_t);

  typedef logic [ITimeWidth+TagWidth-1:0] key_t;

  function automatic key_t bound_key(pd_itime_t itime);
    return {itime, TagWidth'(0)};
  endfunction

  key_t               early_key;
  key_t               root_key;
  logic               early_first;
  logic [LateCut-1:0] early_below_late;
  logic [        2:0] root_below_early;
  logic               pick_early;
  logic               pick_late;

  assign early_key   = {early_rec.itime, early_rec.cls, early_rec.subch};
  assign root_key    = {late_rec[1].itime, late_rec[1].cls, late_rec[1].subch};
  assign early_first = early_key <= root_key;

  always_comb begin
    for (int part = 0; part < LateCut; part++) begin
      early_below_late[part] = !late_cut_valid[part] || early_key <= bound_key(late_cut[part]);
    end
    for (int part = 0; part < 3; part++) begin
      root_below_early[part] = root_key <= bound_key(early_cut[part]);
    end
  end

  assign pick_early = early_rec.valid && (late_rec[1].valid ? early_first : &early_below_late);
  assign pick_late  = late_rec[1].valid && (early_rec.valid ? !early_first : &root_below_early);

  // The side stream's bound without the sequencer's later records, the
  // lowest of the heads and parts above with the sequencer's arriving record
  // in place of its bound. All compares run side by side.
  //
  // The late stream's bound may run past the sequencer's. A sequencer record
  // that then arrives pulls this bound back below the trigger-class key the
  // side leaf has sent, and the leaf holds its bound there.
  localparam int unsigned SideParts = 3 + LateCut;

  function automatic pd_itime_t lowest_of(pd_itime_t [SideParts-1:0] part);
    logic      [SideParts-1:0][SideParts-1:0] below;
    logic                                     first;
    pd_itime_t                                result;

    below = '0;
    for (int left = 0; left < SideParts; left++) begin
      for (int right = left + 1; right < SideParts; right++) begin
        below[left][right] = part[left] <= part[right];
        below[right][left] = !below[left][right];
      end
    end

    result = '0;
    for (int index = 0; index < SideParts; index++) begin
      first = 1'b1;
      for (int other = 0; other < SideParts; other++) begin
        if (other != index) begin
          first = first && below[index][other];
        end
      end
      if (first) begin
        result |= part[index];
      end
    end
    return result;
  endfunction

  pd_itime_t [SideParts-1:0] side_part;
  pd_itime_t                 side_held;

  always_comb begin
    side_part[0] = early_rec.valid ? early_rec.itime : early_cut[0];
    side_part[1] = early_rec.valid ? early_rec.itime
                 : trig_rec.valid ? trig_rec.itime : low_of(seq_rec.valid, seq_rec.itime, seq_held);
    side_part[2] = early_rec.valid ? early_rec.itime : early_cut[2];
    for (int part = 0; part < LateCut; part++) begin
      side_part[3+part] = late_rec[1].valid ? late_rec[1].itime
                        : late_cut_valid[part] ? late_cut[part] : '1;
    end
  end

  assign side_held = lowest_of(side_part);

  // Side stream, sent one record a clock from a register against credits.
  // The bound is registered beside it from the heads and parts of the
  // clock, so it never passes the record taken with it. It need not hold
  // that record's time a clock longer, because the side leaf keeps its own
  // bound at the last record it has passed on.
  logic [$clog2(SideCredits+1)-1:0] side_credits;
  logic                             side_enough;
  logic                             side_take;
  logic                             side_valid_q;
  pd_rec_t                          side_rec_q;
  pd_itime_t                        side_bound_q;

  pd_credit_count #(
    .Depth      (SideCredits),
    .SendWidth  (1),
    .ReturnWidth(1)
  ) u_side_credits (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .sent_i  (side_valid_q),
    .return_i(side_credit_i),
    .avail_o (side_credits),
    .enough_o(side_enough)
  );

  assign side_take    = (pick_early || pick_late) && side_enough;
  assign early_take   = pick_early && side_enough;
  assign late_take[1] = pick_late && side_enough;

  // the early pair's own bound is used in its parts only
  logic unused_side_credits;
  assign unused_side_credits = ^{side_credits, early_bound};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= 1'b0;
      side_bound_q <= '0;
    end else begin
      side_valid_q <= side_take;
      side_bound_q <= side_held;
    end
  end

  always_ff @(posedge clk_i) begin
    if (side_take) begin
      side_rec_q <= pick_early ? early_rec : late_rec[1];
    end
  end

  always_comb begin
    side_rec_o       = side_rec_q;
    side_rec_o.valid = side_valid_q;
  end

  assign side_bound_o = side_bound_q;

  // losses of the clock, registered for the register block
  logic [7:0] drop_count;

  always_comb begin
    drop_count = trig_drops + load_drops + seq_drops;
    for (int subch = 0; subch < NumSubch; subch++) begin
      drop_count = drop_count + viol_queue_drops[subch];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_inc_o  <= '0;
      gap_event_o <= 1'b0;
    end else begin
      drop_inc_o  <= drop_count;
      gap_event_o <= |viol_queue_gap || trig_gap || load_gap || seq_gap;
    end
  end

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

  ap_stats_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stats_push |-> stats_wait_ready);

  // every record still in the late stream is at or above its bound
  for (genvar stream = 1; stream < 2 * LateLeaves; stream++) begin : g_late_checks
    ap_late_above_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      late_rec[stream].valid |-> late_rec[stream].itime >= late_held);
  end

  // every record still in the early stream is at or above the side bound
  ap_load_above_side_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_rec.valid |-> load_rec.itime >= side_held);

  ap_stats_above_side_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stats_rec.valid |-> stats_rec.itime >= side_held);

  ap_soft_above_side_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sw_rec.valid |-> sw_rec.itime >= side_held);

  ap_early_above_side_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    early_rec.valid |-> early_rec.itime >= side_held);

  ap_late_above_side_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_rec[1].valid |-> late_rec[1].itime >= side_held);

  // the final pick and the side bound as a pair and the trees would form them
  pd_itime_t trig_held;
  pd_itime_t loads_held;
  key_t      early_low;
  key_t      late_low;

  assign trig_held  = trig_rec.valid ? trig_rec.itime
                    : lower(low_of(sw_rec.valid, sw_rec.itime, sw_bound),
                            low_of(seq_rec.valid, seq_rec.itime, seq_held));
  assign loads_held = low_of(loads_rec.valid, loads_rec.itime, loads_bound_q);
  assign early_low  = early_rec.valid ? early_key : bound_key(early_bound);
  assign late_low   = late_rec[1].valid ? root_key : bound_key(late_held);

  ap_pick_early_as_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_early == (early_rec.valid && early_low <= late_low));

  ap_pick_late_as_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_late == (late_rec[1].valid && !pick_early && late_low <= early_low));

  ap_side_held_as_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    side_held == lower(early_rec.valid ? early_rec.itime : lower(trig_held, loads_held), late_held));

  // the side stream leaves in key order
  key_t side_last_q;
  logic side_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_sent_q <= 1'b0;
      side_last_q <= '0;
    end else if (side_take) begin
      side_sent_q <= 1'b1;
      side_last_q <= pick_early ? early_key : root_key;
    end
  end

  ap_side_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    side_take && side_sent_q |-> (pick_early ? early_key : root_key) >= side_last_q);

  ap_one_final_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pick_early && pick_late));

  ap_side_above_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    side_rec_o.valid |-> side_rec_o.itime >= side_bound_o);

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

  // the sequencer's bound covers the record in its output register
  ap_seq_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_trig_rec_i.valid |-> seq_trig_rec_i.itime >= seq_trig_bound_i);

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

  ap_seq_gap_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_gap |-> seq_rec.valid);

  ap_seq_empty_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !seq_rec.valid && capture_i |-> seq_bound == seq_queue_bound);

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
