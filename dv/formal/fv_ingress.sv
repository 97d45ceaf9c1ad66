module fv_ingress #(
  parameter int unsigned WatchBits = 8,
  parameter int unsigned NumSubch  = 2
) (
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input pd_pkg::pd_slot_t [ NumSubch-1:0][7:0] tap_i,
  input pd_pkg::pd_ts_t                        stamp_ts_i,
  input logic                                  watch_subch_i,
  input logic             [WatchBits-1:0]      watch_clock_i,
  input logic             [          2:0]      watch_phase_i
);

  import pd_pkg::*;

  function automatic pd_cfg_t ingress_cfg();
    pd_cfg_t cfg;
    cfg           = PdDefaultCfg;
    cfg.SkidDepth = 16;
    cfg.NumSubch  = NumSubch;
    return cfg;
  endfunction

  localparam pd_cfg_t Cfg = ingress_cfg();
  localparam int unsigned PhaseBits = 3;

  typedef logic [ITimeWidth-PhaseBits-1:0] clock_t;

  // the time base: one tap clock of eight CK per clock
  clock_t    tap_clock_q;
  pd_itime_t stamp_itime;

  assign stamp_itime = {tap_clock_q, PhaseBits'(0)};

  pd_lanes_t [NumSubch-1:0] lanes;
  pd_drop_t  [NumSubch-1:0] drop;
  pd_itime_t [NumSubch-1:0] released;

  // with one subchannel every choice names subchannel 0
  int                       watch_subch;

  assign watch_subch = int'(watch_subch_i) % NumSubch;

  // The unit never looks into a command, so the proof gives every command
  // but the watched one an empty payload and a zero timestamp, which keeps
  // the solver's load down. The simulation drives every field.
  pd_slot_t [NumSubch-1:0][7:0] tap;
  pd_ts_t                       stamp_ts;

  always_comb begin
    tap      = tap_i;
    stamp_ts = stamp_ts_i;
`ifdef FORMAL
    stamp_ts = '0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int phase = 0; phase < 8; phase++) begin
        if (subch != watch_subch || phase != int'(watch_phase_i)) begin
          tap[subch][phase]       = '0;
          tap[subch][phase].valid = tap_i[subch][phase].valid;
        end
      end
    end
`endif
  end

  pd_ingress #(
    .Cfg(Cfg)
  ) u_ingress (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tap_i        (tap),
    .stamp_itime_i(stamp_itime),
    .stamp_ts_i   (stamp_ts),
    .lanes_o      (lanes),
    .drop_o       (drop),
    .released_o   (released)
  );

  // One command, chosen by the watch inputs, is followed from its slot to its
  // lane or its drop: its subchannel, the clock count at the edge that
  // samples it and its phase.
  pd_slot_t  watch_slot;
  logic      watch_entering;
  logic      sampled_q;
  logic      known_q;
  pd_slot_t  slot_q;
  pd_itime_t itime_q;
  logic      left_q;
  logic      dropped_q;

  always_comb begin
    watch_slot = '0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int phase = 0; phase < 8; phase++) begin
        if (subch == watch_subch && phase == int'(watch_phase_i)) begin
          watch_slot = tap_i[subch][phase];
        end
      end
    end
  end
  assign watch_entering = tap_clock_q == clock_t'(watch_clock_i) && watch_slot.valid;

  // the watched command on a lane, and in a drop
  logic      [NumLanes-1:0] lane_hit;
  logic                     leaves;
  logic                     drop_hit;
  pd_lanes_t                watch_lanes;
  pd_drop_t                 watch_drop;

  always_comb begin
    watch_lanes = '0;
    watch_drop  = '0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (subch == watch_subch) begin
        watch_lanes = lanes[subch];
        watch_drop  = drop[subch];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_hit[lane] = known_q && watch_lanes[lane].valid && watch_lanes[lane].itime == itime_q;
    end
  end

  assign leaves = |lane_hit;
  assign drop_hit = known_q && watch_drop.valid && watch_drop.first_itime <= itime_q
    && itime_q <= watch_drop.last_itime;

  // the lane that carries it holds the slot's command
  logic intact;

  always_comb begin
    intact = 1'b1;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane_hit[lane]) begin
        intact &= watch_lanes[lane].cmd == slot_q.cmd && watch_lanes[lane].ap == slot_q.ap
          && watch_lanes[lane].rank == slot_q.rank && watch_lanes[lane].bg == slot_q.bg
          && watch_lanes[lane].bank == slot_q.bank && watch_lanes[lane].addr == slot_q.addr;
      end
    end
  end

  // no lane of a later tap clock leaves while the watched command is held
  logic pending;
  logic overtaken;

  assign pending = known_q && !left_q && !dropped_q && !leaves && !drop_hit;

  always_comb begin
    overtaken = 1'b0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lanes[subch][lane].valid
            && lanes[subch][lane].itime[ITimeWidth-1:PhaseBits] > itime_q[ITimeWidth-1:PhaseBits]) begin
          overtaken |= pending;
        end
      end
    end
  end

  // lanes of each subchannel leave in time order
  pd_itime_t [NumSubch-1:0] last_itime_q;
  logic      [NumSubch-1:0] any_left_q;
  logic      [NumSubch-1:0] in_order;
  pd_itime_t                released_min;

  always_comb begin
    released_min = released[0];
    for (int subch = 1; subch < NumSubch; subch++) begin
      if (released[subch] < released_min) begin
        released_min = released[subch];
      end
    end
    for (int subch = 0; subch < NumSubch; subch++) begin
      pd_itime_t previous;
      logic      seen;
      previous        = last_itime_q[subch];
      seen            = any_left_q[subch];
      in_order[subch] = 1'b1;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lanes[subch][lane].valid) begin
          in_order[subch] &= !seen || lanes[subch][lane].itime > previous;
          in_order[subch] &= lanes[subch][lane].itime[ITimeWidth-1:PhaseBits]
            <= released_min[ITimeWidth-1:PhaseBits];
          previous = lanes[subch][lane].itime;
          seen     = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_clock_q  <= '0;
      sampled_q    <= 1'b0;
      known_q      <= 1'b0;
      slot_q       <= '0;
      itime_q      <= '0;
      left_q       <= 1'b0;
      dropped_q    <= 1'b0;
      last_itime_q <= '0;
      any_left_q   <= '0;
    end else begin
      tap_clock_q <= tap_clock_q + 1'b1;
      // the stamp of the clock after the sampling edge is the command's
      sampled_q   <= watch_entering;
      if (watch_entering) begin
        slot_q <= watch_slot;
      end
      if (sampled_q) begin
        known_q <= 1'b1;
        itime_q <= {stamp_itime[ITimeWidth-1:PhaseBits], watch_phase_i};
      end
      left_q    <= left_q || leaves;
      dropped_q <= dropped_q || drop_hit;
      for (int subch = 0; subch < NumSubch; subch++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (lanes[subch][lane].valid) begin
            last_itime_q[subch] <= lanes[subch][lane].itime;
            any_left_q[subch]   <= 1'b1;
          end
        end
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // the watch inputs are fixed
  logic                 watch_subch_q;
  logic [WatchBits-1:0] watch_clock_q;
  logic [          2:0] watch_phase_q;

  always_ff @(posedge clk_i) begin
    watch_subch_q <= watch_subch_i;
    watch_clock_q <= watch_clock_i;
    watch_phase_q <= watch_phase_i;
  end

  // the chosen command is a legal one
  always_comb begin
    assume (!watch_slot.valid || 32'(watch_slot.cmd) <= 32'(CMD_PDX));
  end

  always_comb begin
    if (started_q) begin
      assume ({watch_subch_i, watch_clock_i, watch_phase_i}
        == {watch_subch_q, watch_clock_q, watch_phase_q});
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!(leaves && (left_q || dropped_q || drop_hit)));
      assert (!(drop_hit && (left_q || dropped_q)));
      assert ((lane_hit & (lane_hit - 1'b1)) == '0);
      assert (intact);
      assert (!overtaken);
      assert (&in_order);
`ifdef FV_COVER
      // the chosen command reaches its lane within the bound
      cover (leaves && intact);
`endif
    end
  end
`else
  ap_leaves_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    leaves |-> !left_q && !dropped_q && !drop_hit);

  ap_dropped_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_hit |-> !left_q && !dropped_q);

  ap_one_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_hit));

  ap_intact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leaves |-> intact);

  ap_not_overtaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overtaken);

  ap_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &in_order);
`endif

endmodule
