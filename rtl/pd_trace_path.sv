module pd_trace_path #(
  parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
  parameter type             ureg_req_t = pd_pkg::pd_ureg_req_t,
  parameter type             ureg_rsp_t = pd_pkg::pd_ureg_rsp_t,
  localparam int unsigned    MergeOut   = pd_pkg::merge_out(Cfg.NumSubch)
) (
  input  logic                                                            clk_i,
  // Only the assertions' disable iff reads the reset at the clock.
  // verilator lint_off SYNCASYNCNET
  input  logic                                                            rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                                                            capture_i,
  input  logic                                                            intake_i,
  input  logic                                                            ending_i,
  input  logic                                                            codec_i,
  input  logic                                                            block_start_i,
  input  logic                                                            flush_i,
  input  ureg_req_t                                                       ureg_req_i,
  output ureg_rsp_t                                                       ureg_rsp_o,
  input  pd_pkg::pd_lanes_t [       Cfg.NumSubch-1:0]                     lanes_i,
  input  pd_pkg::pd_drop_t  [       Cfg.NumSubch-1:0]                     drop_i,
  input  pd_pkg::pd_itime_t [       Cfg.NumSubch-1:0]                     released_i,
  input  pd_pkg::pd_viol_t  [       Cfg.NumSubch-1:0][pd_pkg::NumLanes:0] viol_i,
  input  pd_pkg::pd_itime_t [       Cfg.NumSubch-1:0]                     viol_wm_i,
  input  pd_pkg::pd_rec_t                                                 tl_rec_i,
  input  pd_pkg::pd_itime_t                                               now_i,
  input  pd_pkg::pd_ts_t                                                  stamp_ts_i,
  input  logic                                                            sw_trigger_i,
  input  pd_pkg::pd_rec_t                                                 seq_trig_rec_i,
  input  pd_pkg::pd_itime_t                                               seq_trig_bound_i,
  input  pd_pkg::pd_rec_t                                                 stats_rec_i,
  input  pd_pkg::pd_itime_t                                               stats_bound_i,
  output logic                                                            stats_ready_o,
  output pd_pkg::pd_rec_t   [           MergeOut-1:0]                     out_recs_o,
  output logic                                                            out_valid_o,
  input  logic                                                            out_ready_i,
  output pd_pkg::pd_itime_t                                               out_bound_o,
  output logic              [       Cfg.NumSubch-1:0][               7:0] trace_drop_inc_o,
  output logic              [                    7:0]                     side_drop_inc_o,
  output logic                                                            gap_event_o
);

  import pd_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned ViolOut = 2;
  localparam int unsigned ViolTakeWidth = $clog2(ViolOut + 1);
  localparam int unsigned NumLeaves = 2 * NumSubch + 1;
  localparam int unsigned LeafMax = NumLanes + 1;
  localparam int unsigned SendMax = CmdSendMax;
  localparam int unsigned SideLeaf = 2 * NumSubch;

  // merger sources
  pd_rec_t   [NumLeaves-1:0][SendMax-1:0] src_recs;
  pd_rec_t   [ NumSubch-1:0][SendMax-1:0] cmd_recs;
  pd_rec_t   [ NumSubch-1:0]              skid_recs;
  pd_itime_t [ NumSubch-1:0]              skid_bound;
  logic      [ NumSubch-1:0]              skid_credit;
  pd_itime_t [NumLeaves-1:0]              src_bound;
  logic      [NumLeaves-1:0][        2:0] src_credit;

  // commands and skid gaps of each subchannel
  logic      [ NumSubch-1:0]              trace_gap_event;

  // qualifier, trace FIFO and codec of each subchannel
  pd_rec_t   [ NumSubch-1:0][LeafMax-1:0] fifo_recs;
  logic      [ NumSubch-1:0][LeafMax-1:0] fifo_marks;
  pd_itime_t [ NumSubch-1:0]              fifo_bound;
  logic      [ NumSubch-1:0][        2:0] fifo_credit;
  logic      [ NumSubch-1:0]              fifo_ready;
  logic      [ NumSubch-1:0][       31:0] qual_rdata;
  logic      [ NumSubch-1:0][       31:0] codec_rdata;

  // After a software stop only the commands and skid losses stamped before
  // it are taken, so those still inside a skid buffer or the checker keep
  // their place ahead of later records of other subchannels. They arrive
  // within the drain, so 16 bits of the clock number tell before from after.
  // The ring registers intake, so it falls two clocks after the access clock
  // of the clear, and the stop clock registered from the clock number a clock
  // late is that access clock. Its commands and skid losses are taken.
  //
  // At a capture start the commands and skid losses stamped before it are
  // dropped in the same way. Capture rises two clocks after the access clock
  // of the write, and the start clock is the clock number registered twice
  // while capture was off. The 16-bit compare holds only while the start is
  // near, so it applies in the first 4,096 clocks of a capture, long after
  // the event path has passed on the last command stamped before the start.
  localparam int unsigned StartWidth = 12;

  logic [15:0] now_clock_q;
  logic [15:0] stop_clock_q;
  logic [15:0] start_clock_q;
  logic [StartWidth:0] since_start_q;
  logic fresh;
  pd_itime_t now_q;
  pd_itime_t start_itime_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_clock_q   <= '0;
      stop_clock_q  <= '0;
      start_clock_q <= '0;
      since_start_q <= '0;
      now_q         <= '0;
      start_itime_q <= '0;
    end else begin
      now_clock_q <= now_i[18:3];
      now_q       <= now_i;
      if (intake_i) begin
        stop_clock_q <= now_clock_q;
      end
      if (!capture_i) begin
        start_clock_q <= now_clock_q;
        start_itime_q <= now_q;
        since_start_q <= '0;
      end else if (!since_start_q[StartWidth]) begin
        since_start_q <= since_start_q + 1'b1;
      end
    end
  end

  assign fresh = !since_start_q[StartWidth];

  function automatic logic before_stop(logic [15:0] clock);
    return $signed(stop_clock_q - clock) >= 0;
  endfunction

  function automatic logic after_start(logic [15:0] clock);
    return !fresh || $signed(clock - start_clock_q) >= 0;
  endfunction

  pd_lanes_t [NumSubch-1:0] intake_lanes;
  pd_drop_t  [NumSubch-1:0] intake_drop;

  always_comb begin
    intake_lanes = lanes_i;
    intake_drop  = drop_i;
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        intake_lanes[subch][lane].valid = lanes_i[subch][lane].valid &&
            after_start(lanes_i[subch][lane].itime[18:3]) &&
            (intake_i || before_stop(lanes_i[subch][lane].itime[18:3]));
      end
      intake_drop[subch].valid = drop_i[subch].valid &&
          after_start(drop_i[subch].first_itime[18:3]) &&
          (intake_i || before_stop(drop_i[subch].first_itime[18:3]));
    end
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_subch
    pd_lanes_t qualified;

    pd_qualifier #(
      .Cfg       (Cfg),
      .Subch     (subch),
      .ureg_req_t(ureg_req_t)
    ) u_qualifier (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .capture_i (capture_i),
      .lanes_i   (intake_lanes[subch]),
      .lanes_o   (qualified),
      .ureg_req_i(ureg_req_i),
      .rdata_o   (qual_rdata[subch])
    );

    pd_trace_fifo #(
      .Cfg  (Cfg),
      .Subch(subch)
    ) u_trace_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .capture_i    (capture_i),
      .start_i      (start_itime_q),
      .codec_i      (Cfg.HasCodec && codec_i),
      .lanes_i      (qualified),
      .drop_i       (intake_drop[subch]),
      .released_i   (released_i[subch]),
      .load_i       (tl_rec_i.valid),
      .load_itime_i (tl_rec_i.itime),
      .cmd_recs_o   (fifo_recs[subch]),
      .cmd_marks_o  (fifo_marks[subch]),
      .cmd_bound_o  (fifo_bound[subch]),
      .cmd_credit_i (fifo_credit[subch]),
      .cmd_ready_i  (fifo_ready[subch]),
      .skid_rec_o   (skid_recs[subch]),
      .skid_bound_o (skid_bound[subch]),
      .skid_credit_i(skid_credit[subch]),
      .drop_inc_o  (trace_drop_inc_o[subch]),
      .gap_event_o (trace_gap_event[subch])
    );

    pd_rec_t [SendMax-1:0] raw_recs;

    always_comb begin
      raw_recs              = '0;
      raw_recs[LeafMax-1:0] = fifo_recs[subch];
    end

    // With the codec off or left out the raw records go straight to the
    // merger, and the credits return to the trace FIFO. The mode changes
    // only while capture is off.
    if (Cfg.HasCodec) begin : g_codec
      pd_rec_t   [SendMax-1:0] coded;
      pd_itime_t               coded_bound;
      logic                    codec_ready;

      pd_codec #(
        .Cfg       (Cfg),
        .Subch     (subch),
        .ureg_req_t(ureg_req_t)
      ) u_codec (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .enable_i     (codec_i),
        .capture_i    (capture_i),
        .ending_i     (ending_i),
        .block_start_i(block_start_i),
        .flush_i      (flush_i),
        .load_i       (tl_rec_i.valid),
        .load_itime_i (tl_rec_i.itime),
        .in_recs_i    (codec_i ? fifo_recs[subch] : '0),
        .in_marks_i   (codec_i ? fifo_marks[subch] : '0),
        .in_bound_i   (fifo_bound[subch]),
        .in_ready_o   (codec_ready),
        .out_recs_o   (coded),
        .out_bound_o  (coded_bound),
        .out_credit_i (codec_i ? src_credit[subch] : '0),
        .ureg_req_i   (ureg_req_i),
        .rdata_o      (codec_rdata[subch])
      );

      assign cmd_recs[subch]    = codec_i ? coded : raw_recs;
      assign src_bound[subch]   = codec_i ? coded_bound : fifo_bound[subch];
      assign fifo_credit[subch] = codec_i ? '0 : src_credit[subch];
      assign fifo_ready[subch]  = codec_ready;
    end else begin : g_raw
      assign cmd_recs[subch]    = raw_recs;
      assign src_bound[subch]   = fifo_bound[subch];
      assign fifo_credit[subch] = src_credit[subch];
      assign fifo_ready[subch]  = 1'b0;
      assign codec_rdata[subch] = '0;

      logic unused_codec;
      assign unused_codec = ^{codec_i, block_start_i, flush_i, ending_i, fifo_marks[subch]};
    end
  end

  // trace path registers: filters, then the counter blocks
  // The hit is registered here beside the units' read data, which reach the
  // response through the OR alone.
  logic hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= 1'b0;
    end else begin
      hit_q <= (ureg_req_i.addr[9:8] == 2'b00 && ureg_req_i.addr[2:0] != 3'd7) ||
               ureg_req_i.addr[9:3] inside {7'h20, 7'h21, 7'h22};
    end
  end

  always_comb begin
    ureg_rsp_o       = '0;
    ureg_rsp_o.hit   = hit_q;
    ureg_rsp_o.rdata = '0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      ureg_rsp_o.rdata |= qual_rdata[subch] | codec_rdata[subch];
    end
  end

  // violation, trigger, time-load, statistics and skid-gap records
  pd_rec_t [NumSubch-1:0][      ViolOut-1:0] viol_recs;
  logic    [NumSubch-1:0][ViolTakeWidth-1:0] viol_credit;
  pd_rec_t                                   side_rec;
  pd_itime_t                                 side_bound;
  logic                                      side_gap_event;

  pd_side_queue #(
    .Cfg    (Cfg),
    .ViolOut(ViolOut)
  ) u_side_queue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .capture_i       (capture_i),
    .viol_i          (viol_i),
    .viol_wm_i       (viol_wm_i),
    .tl_rec_i        (tl_rec_i),
    .now_i           (now_i),
    .stamp_ts_i      (stamp_ts_i),
    .sw_trigger_i    (sw_trigger_i),
    .seq_trig_rec_i  (seq_trig_rec_i),
    .seq_trig_bound_i(seq_trig_bound_i),
    .stats_rec_i     (stats_rec_i),
    .stats_bound_i   (stats_bound_i),
    .stats_ready_o   (stats_ready_o),
    .skid_recs_i     (skid_recs),
    .skid_bound_i    (skid_bound),
    .skid_credit_o   (skid_credit),
    .viol_recs_o     (viol_recs),
    .viol_bound_o    (src_bound[NumSubch+:NumSubch]),
    .viol_credit_i   (viol_credit),
    .side_rec_o      (side_rec),
    .side_bound_o    (side_bound),
    .side_credit_i   (src_credit[SideLeaf][0]),
    .drop_inc_o      (side_drop_inc_o),
    .gap_event_o     (side_gap_event)
  );

  always_comb begin
    src_recs = 'b0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      src_recs[subch]                       = cmd_recs[subch];
      src_recs[NumSubch+subch][ViolOut-1:0] = viol_recs[subch];
      viol_credit[subch]                    = ViolTakeWidth'(src_credit[NumSubch+subch]);
    end
    src_recs[SideLeaf][0] = side_rec;
  end

  assign src_bound[SideLeaf] = side_bound;

  logic unused_credit;
  assign unused_credit = ^src_credit[SideLeaf][2:1];

  // time-ordered merge
  pd_merger #(
    .Cfg    (Cfg),
    .ViolOut(ViolOut)
  ) u_merger (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .src_recs_i  (src_recs),
    .src_bound_i (src_bound),
    .trig_bound_i(seq_trig_bound_i),
    .src_credit_o(src_credit),
    .out_recs_o  (out_recs_o),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_bound_o (out_bound_o)
  );

  assign gap_event_o = |trace_gap_event || side_gap_event;

`ifndef SYNTHESIS
  initial begin
    assert (NumSubch >= 1 && NumSubch <= MaxSubch);
    assert (Cfg.TraceFifoDepth >= 2);
    assert (Cfg.SideFifoDepth >= 8);
  end

  ap_out_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_recs_o[0].valid);

  // nothing stamped before the start enters the trace FIFOs or the codecs
  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_start_checks
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      ap_lane_after_start :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        capture_i && intake_lanes[subch][lane].valid |->
          intake_lanes[subch][lane].itime >= start_itime_q)
      else $error("pd_trace_path: lane at %0d taken before the start at %0d",
                  intake_lanes[subch][lane].itime, start_itime_q);
    end

    ap_drop_after_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      capture_i && intake_drop[subch].valid |-> intake_drop[subch].first_itime >= start_itime_q)
    else $error("pd_trace_path: skid loss at %0d taken before the start at %0d",
                intake_drop[subch].first_itime, start_itime_q);

    ap_codec_after_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      capture_i && codec_i && fifo_ready[subch] && fifo_recs[subch][0].valid |->
        fifo_recs[subch][0].itime >= start_itime_q)
    else $error("pd_trace_path: bundle at %0d offered to the codec before the start at %0d",
                fifo_recs[subch][0].itime, start_itime_q);
  end

  ap_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
    out_recs_o
  ));
`endif

endmodule
