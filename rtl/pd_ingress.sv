module pd_ingress #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg,
  parameter type slot_t = pd_pkg::pd_slot_t
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  slot_t             [Cfg.NumSubch-1:0][7:0] tap_i,
  input  pd_pkg::pd_itime_t                         stamp_itime_i,
  input  pd_pkg::pd_ts_t                            stamp_ts_i,
  output pd_pkg::pd_lanes_t [Cfg.NumSubch-1:0]      lanes_o,
  output pd_pkg::pd_drop_t  [Cfg.NumSubch-1:0]      drop_o,
  output pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]      released_o
);

  import pd_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned Phases = PhasesPerClock;
  localparam int unsigned PhaseBits = $clog2(Phases);
  localparam pd_ts_t TsMask = (Cfg.TsWidth >= TsMaxWidth) ? '1 : ((pd_ts_t'(1) << Cfg.TsWidth) - 1);
  // a held record is at most about 32 * NumSubch / NumLanes tap clocks old, so
  // 8-bit tap clock tags compare without ambiguity up to eight subchannels
  localparam int unsigned TagWidth = 8;

  // stamp every phase once for all subchannels, from the timestamp of phase 0
  logic   [Phases-1:0][PhaseBits:0]   phase_lo;
  logic   [TsMaxWidth-PhaseBits-1:0] stamp_hi_carry;
  pd_ts_t [Phases-1:0]               phase_ts_d;

  assign stamp_hi_carry = stamp_ts_i[TsMaxWidth-1:PhaseBits] + 1'b1;

  always_comb begin
    for (int phase = 0; phase < Phases; phase++) begin
      phase_lo[phase] = {1'b0, stamp_ts_i[PhaseBits-1:0]} + (PhaseBits + 1)'(phase);
      phase_ts_d[phase] = {
        phase_lo[phase][PhaseBits] ? stamp_hi_carry : stamp_ts_i[TsMaxWidth-1:PhaseBits],
        phase_lo[phase][PhaseBits-1:0]
      } & TsMask;
    end
  end

  pd_itime_t              clock_itime_q;
  pd_ts_t    [Phases-1:0] phase_ts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_itime_q <= '0;
      phase_ts_q    <= '0;
    end else begin
      clock_itime_q <= stamp_itime_i;
      phase_ts_q    <= phase_ts_d;
    end
  end

  // one skid buffer per subchannel, released in step
  logic [NumSubch-1:0]               hold_valid;
  logic [NumSubch-1:0][TagWidth-1:0] hold_tag;

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_skid
    pd_ingress_skid #(
      .Cfg     (Cfg),
      .slot_t  (slot_t),
      .TagWidth(TagWidth)
    ) u_skid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tap_i        (tap_i[subch]),
      .clock_itime_i(clock_itime_q),
      .phase_ts_i   (phase_ts_q),
      .next_itime_i (stamp_itime_i),
      .hold_valid_o (hold_valid[subch]),
      .hold_tag_o   (hold_tag[subch]),
      .hold_valid_i (hold_valid),
      .hold_tag_i   (hold_tag),
      .lanes_o      (lanes_o[subch]),
      .drop_o       (drop_o[subch]),
      .released_o   (released_o[subch])
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (NumSubch >= 1 && NumSubch <= MaxSubch);
    assert (Cfg.TsWidth >= RawTsWidth && Cfg.TsWidth <= TsMaxWidth);
  end

  // no lane leaves ahead of an earlier tap clock still held by any subchannel
  pd_itime_t released_min;

  always_comb begin
    released_min = released_o[0];
    for (int subch = 1; subch < NumSubch; subch++) begin
      if (released_o[subch] < released_min) begin
        released_min = released_o[subch];
      end
    end
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_in_step
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      ap_in_step :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        lanes_o[subch][lane].valid
        |-> (lanes_o[subch][lane].itime >> PhaseBits) <= (released_min >> PhaseBits));
    end
  end
`endif

endmodule
