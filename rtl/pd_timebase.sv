module pd_timebase #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic              [63:0] systime_i,
  input  logic                     systime_load_i,
  output pd_pkg::pd_itime_t        stamp_itime_o,
  output pd_pkg::pd_ts_t           stamp_offset_o,
  output pd_pkg::pd_itime_t        now_o,
  output logic                     load_seen_o,
  output pd_pkg::pd_itime_t        load_itime_o,
  output pd_pkg::pd_ts_t           offset_o,
  output pd_pkg::pd_rec_t          tl_rec_o
);

  import pd_pkg::*;

  localparam int unsigned PhaseBits = $clog2(PhasesPerClock);
  localparam int unsigned HalfWidth = ITimeWidth / 2;
  localparam pd_itime_t ClockStep = pd_itime_t'(PhasesPerClock);
  localparam pd_ts_t TsMask = (Cfg.TsWidth >= TsMaxWidth) ? '1 : ((pd_ts_t'(1) << Cfg.TsWidth) - 1);
  localparam int unsigned TimeLoadBytes = 24;

  typedef logic [HalfWidth-1:0] half_t;

  // clock count
  logic      [ITimeWidth-PhaseBits-1:0] clock_q;
  pd_itime_t                            now;

  assign now = {clock_q, PhaseBits'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q <= '0;
    end else begin
      clock_q <= clock_q + 1'b1;
    end
  end

  // offset of a load, systime minus now, as two 32-bit halves with carry select
  logic   [HalfWidth:0] load_lo;
  half_t                load_hi_borrow;
  half_t                load_hi_plain;
  pd_ts_t               load_offset;

  assign load_lo = {1'b0, systime_i[HalfWidth-1:0]} + {1'b0, ~now[HalfWidth-1:0]} + 1'b1;
  assign load_hi_plain = systime_i[ITimeWidth-1:HalfWidth] + ~now[ITimeWidth-1:HalfWidth] + 1'b1;
  assign load_hi_borrow = systime_i[ITimeWidth-1:HalfWidth] + ~now[ITimeWidth-1:HalfWidth];
  assign load_offset = {
    load_lo[HalfWidth] ? load_hi_plain : load_hi_borrow, load_lo[HalfWidth-1:0]
  } & TsMask;

  // timestamp of the load clock in the old base
  pd_ts_t               offset_q;
  logic   [HalfWidth:0] old_lo;
  half_t                old_hi_carry;
  half_t                old_hi_plain;
  pd_ts_t               old_ts;

  assign old_lo = {1'b0, now[HalfWidth-1:0]} + {1'b0, offset_q[HalfWidth-1:0]};
  assign old_hi_plain = now[ITimeWidth-1:HalfWidth] + offset_q[ITimeWidth-1:HalfWidth];
  assign old_hi_carry = now[ITimeWidth-1:HalfWidth] + offset_q[ITimeWidth-1:HalfWidth] + 1'b1;
  assign old_ts = {old_lo[HalfWidth] ? old_hi_carry : old_hi_plain, old_lo[HalfWidth-1:0]} & TsMask;

  // offset and load registers
  pd_itime_t stamp_itime_q;
  logic      load_seen_q;
  pd_itime_t load_itime_q;
  logic      tl_valid_q;
  pd_ts_t    tl_new_q;
  pd_ts_t    tl_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_itime_q <= '0;
      offset_q      <= '0;
      load_seen_q   <= 1'b0;
      load_itime_q  <= '0;
      tl_valid_q    <= 1'b0;
      tl_new_q      <= '0;
      tl_old_q      <= '0;
    end else begin
      stamp_itime_q <= now;
      tl_valid_q    <= systime_load_i;
      if (systime_load_i) begin
        offset_q     <= load_offset;
        load_seen_q  <= 1'b1;
        load_itime_q <= now;
        tl_new_q     <= pd_ts_t'(systime_i) & TsMask;
        tl_old_q     <= old_ts;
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

  assign stamp_itime_o  = stamp_itime_q;
  assign stamp_offset_o = offset_q;
  assign now_o          = now;
  assign load_seen_o    = load_seen_q;
  assign load_itime_o   = load_itime_q;
  assign offset_o       = offset_q;

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.TsWidth >= RawTsWidth && Cfg.TsWidth <= TsMaxWidth);
  end

  ap_now_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> now == $past(now) + ClockStep);

  ap_stamp_trails_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> stamp_itime_q == $past(now));

  ap_offset_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (offset_q & ~TsMask) == '0);

  ap_load_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    systime_load_i |=> tl_valid_q && ((stamp_itime_q + offset_q) & TsMask) == tl_new_q);

  ap_offset_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !systime_load_i |=> $stable(offset_q));
`endif

endmodule
