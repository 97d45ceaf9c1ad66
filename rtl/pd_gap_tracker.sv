module pd_gap_tracker #(
  parameter pd_pkg::pd_gap_src_e Source   = pd_pkg::GAP_TRACE,
  parameter int unsigned         Subch    = 0,
  parameter int unsigned         AddWidth = 4
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       clear_i,
  input  logic                                       add_i,
  input  logic              [          AddWidth-1:0] add_count_i,
  input  pd_pkg::pd_itime_t                          add_first_itime_i,
  input  pd_pkg::pd_ts_t                             add_first_ts_i,
  input  logic              [pd_pkg::RawTsWidth-1:0] add_last_ts_i,
  input  logic                                       take_i,
  output logic                                       pending_o,
  output logic                                       split_o,
  output pd_pkg::pd_itime_t                          first_itime_o,
  output pd_pkg::pd_rec_t                            rec_o
);

  import pd_pkg::*;

  localparam int unsigned CountWidth = 32;
  localparam int unsigned FieldWidth = 16;
  localparam int unsigned GapBytes = 16;
  localparam logic [CountWidth-1:0] FieldMax = {
    {(CountWidth - FieldWidth) {1'b0}}, {FieldWidth{1'b1}}
  };

  typedef logic [CountWidth-1:0] count_t;

  logic                       pending_q;
  count_t                     count_q;
  pd_itime_t                  first_itime_q;
  pd_ts_t                     first_ts_q;
  logic      [RawTsWidth-1:0] last_ts_q;

  // a run longer than the count field leaves as several records of one span
  logic                       split;

  assign split = count_q > FieldMax;

  // What is left after a take, and the new count. A part taken from a long
  // run is subtracted in the same adder as the losses of the clock.
  logic base_pending;
  logic part_taken;
  count_t operand;
  logic [CountWidth:0] sum_wide;
  count_t sum;

  assign part_taken   = take_i && split;
  assign base_pending = take_i ? split : pending_q;
  assign operand      = (add_i ? count_t'(add_count_i) : '0) - (part_taken ? FieldMax : '0);
  assign sum_wide     = {1'b0, count_q} + {1'b0, operand};

  // saturating, far beyond any stall the capture can see
  assign sum          = (sum_wide[CountWidth] && !part_taken) ? '1 : sum_wide[CountWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      count_q   <= '0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
      count_q   <= '0;
    end else if (add_i) begin
      pending_q <= 1'b1;
      count_q   <= base_pending ? sum : count_t'(add_count_i);
    end else begin
      pending_q <= base_pending;
      count_q   <= base_pending ? sum : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_i && !base_pending) begin
      first_itime_q <= add_first_itime_i;
      first_ts_q    <= add_first_ts_i;
    end
    if (add_i) begin
      last_ts_q <= add_last_ts_i;
    end
  end

  // gap record
  logic [FieldWidth-1:0] field_count;

  assign field_count = split ? FieldWidth'(FieldMax) : count_q[FieldWidth-1:0];

  always_comb begin
    rec_o = '0;
    if (pending_q) begin
      rec_o.valid        = 1'b1;
      rec_o.itime        = first_itime_q;
      rec_o.ts           = first_ts_q;
      rec_o.cls          = CLS_GAP;
      rec_o.subch        = pd_subch_t'(Subch);
      rec_o.len          = 6'(GapBytes);
      rec_o.data[7:0]    = KIND_GAP;
      rec_o.data[15:8]   = {2'b00, Source, pd_subch_t'(Subch)};
      rec_o.data[31:16]  = field_count;
      rec_o.data[79:32]  = first_ts_q[RawTsWidth-1:0];
      rec_o.data[127:80] = last_ts_q;
    end
  end

  assign pending_o     = pending_q;
  assign split_o       = pending_q && split;
  assign first_itime_o = first_itime_q;

`ifndef SYNTHESIS
  ap_take_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> pending_q);

  ap_add_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) add_i |-> add_count_i != '0);

  ap_pending_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> count_q != '0);

  ap_first_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_q && !take_i && !clear_i |=> pending_q && $stable(
      first_itime_q
  ));

  ap_split_keeps_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i && split && !clear_i |=> pending_q && $stable(
      first_itime_q
  ));
`endif

endmodule
