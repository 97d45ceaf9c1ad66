module pd_timebase #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic              [63:0] systime_i,
  input  logic                     systime_load_i,
  output pd_pkg::pd_itime_t        stamp_itime_o,
  output pd_pkg::pd_ts_t           stamp_ts_o,
  output pd_pkg::pd_itime_t        now_o,
  output logic                     load_seen_o,
  output pd_pkg::pd_itime_t        load_itime_o,
  output pd_pkg::pd_rec_t          tl_rec_o
);

  import pd_pkg::*;

  localparam int unsigned PhaseBits = $clog2(PhasesPerClock);
  localparam pd_itime_t ClockStep = pd_itime_t'(PhasesPerClock);
  localparam pd_ts_t TsMask = (Cfg.TsWidth >= TsMaxWidth) ? '1 : ((pd_ts_t'(1) << Cfg.TsWidth) - 1);
  localparam int unsigned TimeLoadBytes = 24;

  // clock count, as two halves so that no carry runs the full width
  localparam int unsigned ClockBits = ITimeWidth - PhaseBits;
  localparam int unsigned ClockLowBits = ClockBits / 2;
  localparam int unsigned ClockHighBits = ClockBits - ClockLowBits;

  logic      [ ClockLowBits-1:0] clock_low_q;
  logic      [ClockHighBits-1:0] clock_high_q;
  pd_itime_t                     now;

  assign now = {clock_high_q, clock_low_q, PhaseBits'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_low_q  <= '0;
      clock_high_q <= '0;
    end else begin
      clock_low_q <= clock_low_q + 1'b1;
      if (&clock_low_q) begin
        clock_high_q <= clock_high_q + 1'b1;
      end
    end
  end

  // systime_i loads the timestamp of the stamped clock with no arithmetic. The
  // timestamp steps only from the second clock after reset, because the first
  // two both stamp clock 0. The offset has no register of its own: it is the
  // stamp less the stamp's internal time, and its readers form it from both.
  pd_itime_t stamp_itime_q;
  pd_ts_t    stamp_ts_q;
  logic      stepping_q;
  pd_ts_t    next_ts;
  pd_ts_t    systime;

  // one clock step of the timestamp, as two halves like the clock count
  localparam int unsigned StepBits = TsMaxWidth - PhaseBits;
  localparam int unsigned StepLowBits = StepBits / 2;
  localparam int unsigned StepHighBits = StepBits - StepLowBits;

  logic [ StepLowBits-1:0] step_low;
  logic [StepHighBits-1:0] step_high;

  assign step_low  = stamp_ts_q[PhaseBits+:StepLowBits] + 1'b1;
  assign step_high = stamp_ts_q[TsMaxWidth-1-:StepHighBits]
      + StepHighBits'(&stamp_ts_q[PhaseBits+:StepLowBits]);

  assign systime = pd_ts_t'(systime_i) & TsMask;
  assign next_ts = stepping_q ? ({step_high, step_low, stamp_ts_q[PhaseBits-1:0]} & TsMask)
      : stamp_ts_q;

  // load registers
  logic      load_seen_q;
  pd_itime_t load_itime_q;
  logic      tl_valid_q;
  pd_ts_t    tl_new_q;
  pd_ts_t    tl_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_itime_q <= '0;
      stamp_ts_q    <= '0;
      stepping_q    <= 1'b0;
      load_seen_q   <= 1'b0;
      load_itime_q  <= '0;
      tl_valid_q    <= 1'b0;
      tl_new_q      <= '0;
      tl_old_q      <= '0;
    end else begin
      stamp_itime_q <= now;
      stamp_ts_q    <= systime_load_i ? systime : next_ts;
      stepping_q    <= 1'b1;
      tl_valid_q    <= systime_load_i;
      if (systime_load_i) begin
        load_seen_q  <= 1'b1;
        load_itime_q <= now;
        tl_new_q     <= systime;
        tl_old_q     <= next_ts;
      end
    end
  end

  // time-load record
  always_comb begin
    tl_rec_o                       = '0;
    tl_rec_o.valid                 = tl_valid_q;
    tl_rec_o.itime                 = load_itime_q;
    tl_rec_o.ts                    = tl_new_q;
    tl_rec_o.cls                   = CLS_TIME_LOAD;
    tl_rec_o.len                   = 6'(TimeLoadBytes);
    tl_rec_o.data[7:0]             = KIND_TIME_LOAD;
    tl_rec_o.data[64+:TsMaxWidth]  = tl_new_q;
    tl_rec_o.data[128+:TsMaxWidth] = tl_old_q;
  end

  assign stamp_itime_o = stamp_itime_q;
  assign stamp_ts_o    = stamp_ts_q;
  assign now_o         = now;
  assign load_seen_o   = load_seen_q;
  assign load_itime_o  = load_itime_q;

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.TsWidth >= RawTsWidth && Cfg.TsWidth <= TsMaxWidth);
  end

  // The sampled reset starts each check, because flops still in reset at the
  // edge that releases it do not step there.
  ap_now_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni |=> now == $past(now) + ClockStep);

  ap_stamp_trails_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> stamp_itime_q == $past(now));

  ap_offset_zero_before_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_seen_q |-> stamp_ts_q == (pd_ts_t'(stamp_itime_q) & TsMask));

  ap_load_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && systime_load_i |=> tl_valid_q && stamp_ts_q == tl_new_q &&
    stamp_itime_q == load_itime_q);

  ap_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stepping_q |-> next_ts == ((stamp_ts_q + ClockStep) & TsMask));

`endif

endmodule
