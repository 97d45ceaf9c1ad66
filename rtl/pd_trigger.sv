module pd_trigger #(
    parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
    parameter type             ureg_req_t = pd_pkg::pd_ureg_req_t,
    parameter type             ureg_rsp_t = pd_pkg::pd_ureg_rsp_t
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  pd_pkg::pd_lanes_t [Cfg.NumSubch-1:0]                     lanes_i,
    input  pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                     released_i,
    input  pd_pkg::pd_viol_t  [Cfg.NumSubch-1:0][pd_pkg::NumLanes:0] viol_i,
    input  pd_pkg::pd_itime_t                                        stamp_itime_i,
    input  pd_pkg::pd_ts_t                                           stamp_ts_i,
    input  logic                                                     trig_i,
    output logic                                                     trig_o,
    output pd_pkg::pd_rec_t                                          rec_o,
    output pd_pkg::pd_itime_t                                        bound_o,
    input  ureg_req_t                                                req_i,
    output ureg_rsp_t                                                rsp_o
);

  import pd_pkg::*;
  import pd_trig_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned NumRec = NumSubch * NumLanes;
  localparam int unsigned NumCmp = Cfg.TrigComparators;
  localparam int unsigned NumStates = Cfg.TrigStates;
  localparam int unsigned LastPhase = PhasesPerClock - 1;
  localparam int unsigned CompareStages = 3;
  localparam pd_ts_t TsMask = (Cfg.TsWidth >= TsMaxWidth) ? '1 : ((pd_ts_t'(1) << Cfg.TsWidth) - 1);

  // registers
  logic                                                   arm;
  pd_trig_cmp_t       [     NumCmp-1:0]                   cmp_cfg;
  pd_trig_state_cfg_t [  NumStates-1:0]                   state_cfg;
  pd_trig_common_t                                        common_cfg;
  pd_trig_state_t                                         seq_state;
  logic               [NumCounters-1:0][CounterWidth-1:0] counter;
  logic               [            7:0]                   fires_inc;
  logic               [            7:0]                   lost_inc;

  pd_trig_regs #(
      .Cfg       (Cfg),
      .ureg_req_t(ureg_req_t),
      .ureg_rsp_t(ureg_rsp_t)
  ) u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .rsp_o      (rsp_o),
      .arm_o      (arm),
      .cmp_o      (cmp_cfg),
      .state_o    (state_cfg),
      .common_o   (common_cfg),
      .state_i    (seq_state),
      .counter_i  (counter),
      .fires_inc_i(fires_inc),
      .lost_inc_i (lost_inc)
  );

  // step of the lanes: arming, trigger input, clock slot and the bound of its records
  logic      arm_q;
  logic      trig_in_q;
  logic      trig_wait_q;
  logic      trig_lane_q;
  pd_itime_t stamp_itime_q;
  pd_ts_t    stamp_ts_q;
  pd_itime_t stamp_itime_lane_q;
  pd_ts_t    stamp_ts_lane_q;
  pd_itime_t released_min_q;
  pd_itime_t released_min;

  // The released times of the subchannels lie as close together as the
  // records of one step (pd_trig_compare), so their low bits find the lowest
  // in a tree of wrapping differences.
  localparam int unsigned PhaseBits = $clog2(PhasesPerClock);
  localparam int unsigned TrailClocks = (Cfg.SkidDepth * NumSubch - 1) / NumLanes;
  localparam int unsigned OrderBits = $clog2(((TrailClocks + 1) << PhaseBits) + 1) + 1;

  typedef logic [OrderBits-1:0] order_t;

  pd_itime_t [2*NumSubch-1:1] released_tree;

  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      released_tree[NumSubch+subch] = released_i[subch];
    end
    for (int node = NumSubch - 1; node >= 1; node--) begin
      order_t distance;
      distance = released_tree[2*node+1][OrderBits-1:0] - released_tree[2*node][OrderBits-1:0];
      released_tree[node] = distance[OrderBits-1] ? released_tree[2*node+1] : released_tree[2*node];
    end
  end

  assign released_min = released_tree[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q              <= 1'b0;
      trig_in_q          <= 1'b0;
      trig_wait_q        <= 1'b0;
      trig_lane_q        <= 1'b0;
      stamp_itime_q      <= '0;
      stamp_ts_q         <= '0;
      stamp_itime_lane_q <= '0;
      stamp_ts_lane_q    <= '0;
      released_min_q     <= '0;
    end else begin
      arm_q              <= arm;
      trig_in_q          <= trig_i;
      trig_wait_q        <= trig_in_q;
      trig_lane_q        <= trig_wait_q;
      stamp_itime_q      <= stamp_itime_i;
      stamp_ts_q         <= stamp_ts_i;
      stamp_itime_lane_q <= stamp_itime_q;
      stamp_ts_lane_q    <= stamp_ts_q;
      released_min_q     <= released_min;
    end
  end

  typedef struct packed {
    logic      arm;
    logic      ext;
    pd_itime_t slot_itime;
    pd_ts_t    slot_ts;
    pd_itime_t bound;
  } step_t;

  step_t     [CompareStages:0] step;
  pd_itime_t                   slot_itime;

  // the lanes seen just after an arming write belong to the step of its clock
  assign slot_itime         = stamp_itime_lane_q + pd_itime_t'(LastPhase);
  assign step[0].arm        = arm_q;
  assign step[0].ext        = trig_lane_q;
  assign step[0].slot_itime = slot_itime;
  assign step[0].slot_ts    = (stamp_ts_lane_q + pd_ts_t'(LastPhase)) & TsMask;
  assign step[0].bound      = (slot_itime < released_min_q) ? slot_itime : released_min_q;

  for (genvar stage = 0; stage < CompareStages; stage++) begin : g_step
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step[stage+1] <= '0;
      end else begin
        step[stage+1] <= step[stage];
      end
    end
  end

  // comparators and order
  logic      [NumRec-1:0]               pos_valid;
  pd_itime_t [NumRec-1:0]               pos_itime;
  pd_ts_t    [NumRec-1:0]               pos_ts;
  pd_subch_t [NumRec-1:0]               pos_subch;
  logic      [NumRec-1:0][  NumCmp-1:0] pos_hits;
  logic      [NumRec-1:0][NumCross-1:0] pos_cross;
  logic      [NumRec-1:0][  NumRec-1:0] pos_src;
  logic      [NumRec-1:0]               lane_valid;
  pd_itime_t [NumRec-1:0]               lane_itime;

  pd_trig_compare #(
      .Cfg(Cfg)
  ) u_compare (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lanes_i     (lanes_i),
      .cmp_i       (cmp_cfg),
      .cross_i     (common_cfg.cross_terms),
      .pos_valid_o (pos_valid),
      .pos_itime_o (pos_itime),
      .pos_ts_o    (pos_ts),
      .pos_subch_o (pos_subch),
      .pos_hits_o  (pos_hits),
      .pos_cross_o (pos_cross),
      .pos_src_o   (pos_src),
      .lane_valid_o(lane_valid),
      .lane_itime_o(lane_itime)
  );

  // The sequencer takes its settings from a copy that follows the step about
  // to enter it, and only while that step is armed. A write after a disarm
  // then reaches the steps of the next arming and never those still in
  // flight, because it lands at least three clocks after the disarm.
  pd_trig_state_cfg_t [NumStates-1:0] step_state_cfg;
  pd_trig_common_t                    step_common_cfg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_state_cfg  <= '0;
      step_common_cfg <= '0;
    end else if (step[CompareStages-1].arm) begin
      step_state_cfg  <= state_cfg;
      step_common_cfg <= common_cfg;
    end
  end

  // sequencer
  pd_trig_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pos_valid_i (pos_valid),
      .pos_itime_i (pos_itime),
      .pos_ts_i    (pos_ts),
      .pos_subch_i (pos_subch),
      .pos_hits_i  (pos_hits),
      .pos_cross_i (pos_cross),
      .pos_src_i   (pos_src),
      .lane_valid_i(lane_valid),
      .lane_itime_i(lane_itime),
      .viol_i      (viol_i),
      .step_arm_i  (step[CompareStages].arm),
      .step_ext_i  (step[CompareStages].ext),
      .slot_itime_i(step[CompareStages].slot_itime),
      .slot_ts_i   (step[CompareStages].slot_ts),
      .bound_i     (step[CompareStages].bound),
      .next_bound_i(step[CompareStages-1].bound),
      .state_cfg_i (step_state_cfg),
      .common_i    (step_common_cfg),
      .trig_o      (trig_o),
      .rec_o       (rec_o),
      .bound_o     (bound_o),
      .state_o     (seq_state),
      .counter_o   (counter),
      .fires_inc_o (fires_inc),
      .lost_inc_o  (lost_inc)
  );

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.TrigStates >= 4 && Cfg.TrigStates <= MaxStates);
    assert (Cfg.TrigComparators >= 4 && Cfg.TrigComparators <= MaxComparators);
  end

  // the tree finds the lowest released time of the full values
  pd_itime_t released_lowest;

  always_comb begin
    released_lowest = released_i[0];
    for (int subch = 1; subch < NumSubch; subch++) begin
      if (released_i[subch] < released_lowest) begin
        released_lowest = released_i[subch];
      end
    end
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_released_span
    ap_released_span :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      released_i[subch] - released_lowest < (pd_itime_t'(1) << (OrderBits - 1)));
  end

  ap_released_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni) released_min == released_lowest);

  // a lane of an empty skid buffer belongs to the step's tap clock
  ap_slot_after_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lanes_i[0][0].valid |-> lanes_i[0][0].itime <= step[0].slot_itime);

  // no setting changes while an armed step is in the comparators or waits for its copy
  ap_settings_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step[0].arm || step[1].arm || step[2].arm |-> $stable(cmp_cfg) && $stable(state_cfg) &&
      $stable(common_cfg));

  // the record of a fire leaves three clocks after trig_o rises
  ap_fire_follows_trig :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_o.valid && rec_o.data[15:8] == SourceFire |-> $past(
      trig_o, 3
  ));
`endif

endmodule
