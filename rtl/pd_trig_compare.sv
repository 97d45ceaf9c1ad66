module pd_trig_compare #(
    parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input pd_pkg::pd_lanes_t [Cfg.NumSubch-1:0] lanes_i,
    input pd_trig_pkg::pd_trig_cmp_t [Cfg.TrigComparators-1:0] cmp_i,
    input pd_trig_pkg::pd_trig_cross_t [pd_trig_pkg::NumCross-1:0] cross_i,
    output logic [Cfg.NumSubch*pd_pkg::NumLanes-1:0] pos_valid_o,
    output pd_pkg::pd_itime_t [Cfg.NumSubch*pd_pkg::NumLanes-1:0] pos_itime_o,
    output pd_pkg::pd_ts_t [Cfg.NumSubch*pd_pkg::NumLanes-1:0] pos_ts_o,
    output pd_pkg::pd_subch_t [Cfg.NumSubch*pd_pkg::NumLanes-1:0] pos_subch_o,
    output logic [Cfg.NumSubch*pd_pkg::NumLanes-1:0][Cfg.TrigComparators-1:0] pos_hits_o,
    output logic [Cfg.NumSubch*pd_pkg::NumLanes-1:0][pd_trig_pkg::NumCross-1:0] pos_cross_o,
    output logic [Cfg.NumSubch*pd_pkg::NumLanes-1:0][Cfg.NumSubch*pd_pkg::NumLanes-1:0] pos_src_o,
    output logic [Cfg.NumSubch*pd_pkg::NumLanes-1:0] lane_valid_o,
    output pd_pkg::pd_itime_t [Cfg.NumSubch*pd_pkg::NumLanes-1:0] lane_itime_o
);

  import pd_pkg::*;
  import pd_trig_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned NumRec = NumSubch * NumLanes;
  localparam int unsigned NumCmp = Cfg.TrigComparators;
  localparam int unsigned RankWidth = $clog2(NumRec + 1);
  localparam int unsigned PhaseBits = $clog2(PhasesPerClock);

  // A record waits in its skid buffer only while records of its own or an
  // earlier tap clock leave ahead of it, at least NumLanes of them in every
  // clock across the subchannels, so it leaves within TrailClocks clocks of
  // its arrival. The records of one step then lie less than
  // (TrailClocks + 1) tap clocks apart, and the low OrderBits bits of their
  // internal times order them as a wrapping difference.
  localparam int unsigned TrailClocks = (Cfg.SkidDepth * NumSubch - 1) / NumLanes;
  localparam int unsigned SpanBits = $clog2(((TrailClocks + 1) << PhaseBits) + 1);
  localparam int unsigned OrderBits = SpanBits + 1;

  typedef logic [OrderBits-1:0] order_t;

  typedef logic [NumCmp-1:0] hits_t;

  // the raw command record as a comparator sees it, without the tracker's row
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [RecBits-1:0] compare_record(pd_lane_t lane, int unsigned subch);
    logic [RecBits-1:0] rec;
    logic               column;
    column     = lane.cmd inside {CMD_RD, CMD_WR};
    rec        = '0;
    rec[4:0]   = lane.cmd;
    rec[5]     = lane.ap;
    rec[8:6]   = 3'(subch);
    rec[12:9]  = lane.rank;
    rec[15:13] = lane.bg;
    rec[17:16] = lane.bank;
    rec[35:18] = column ? '0 : lane.addr;
    rec[46:36] = column ? lane.addr[ColWidth-1:0] : '0;
    rec[94:47] = lane.ts[RawTsWidth-1:0];
    return rec;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // stage a: comparator hits
  logic      [NumRec-1:0] a_valid_q;
  pd_itime_t [NumRec-1:0] a_itime_q;
  pd_ts_t    [NumRec-1:0] a_ts_q;
  hits_t     [NumRec-1:0] a_hits_q;
  hits_t     [NumRec-1:0] a_hits;

  always_comb begin
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        logic [RecBits-1:0] rec;
        rec = compare_record(lanes_i[subch][lane], subch);
        for (int cmp = 0; cmp < NumCmp; cmp++) begin
          a_hits[subch*NumLanes+lane][cmp] = lanes_i[subch][lane].valid &&
              ((rec ^ cmp_i[cmp].match) & cmp_i[cmp].mask) == '0 &&
              (cmp_i[cmp].any || cmp_i[cmp].subch == 3'(subch));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= '0;
    end else begin
      for (int subch = 0; subch < NumSubch; subch++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          a_valid_q[subch*NumLanes+lane] <= lanes_i[subch][lane].valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    a_hits_q <= a_hits;
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        a_itime_q[subch*NumLanes+lane] <= lanes_i[subch][lane].itime;
        a_ts_q[subch*NumLanes+lane]    <= lanes_i[subch][lane].ts;
      end
    end
  end

  // Pairs of records, each pair once with its lower index first. A pair is
  // ordered as the lanes arrive, so the next stage only counts.
  localparam int unsigned NumPairs = NumRec * (NumRec - 1) / 2;

  function automatic int unsigned pair_of(int unsigned low, int unsigned high);
    return high * (high - 1) / 2 + low;
  endfunction

  // low lies before high when their difference is positive or zero, because
  // at equal times the lower subchannel goes first
  function automatic logic order_before(order_t low, order_t high);
    order_t distance;
    distance = high - low;
    return !distance[OrderBits-1];
  endfunction

  logic [NumPairs-1:0] pair_before;
  logic [NumPairs-1:0] pair_same_clock;
  logic [NumPairs-1:0] a_before_q;
  logic [NumPairs-1:0] a_same_clock_q;

  always_comb begin
    for (int high = 1; high < NumRec; high++) begin
      for (int low = 0; low < high; low++) begin
        order_t low_order;
        order_t high_order;
        low_order  = lanes_i[low/NumLanes][low%NumLanes].itime[OrderBits-1:0];
        high_order = lanes_i[high/NumLanes][high%NumLanes].itime[OrderBits-1:0];
        if (low / NumLanes == high / NumLanes) begin
          // lanes of one subchannel leave in time order
          pair_before[pair_of(low, high)]     = 1'b1;
          pair_same_clock[pair_of(low, high)] = 1'b0;
        end else begin
          pair_before[pair_of(low, high)] = order_before(low_order, high_order);
          pair_same_clock[pair_of(low, high)] = low_order[OrderBits-1:PhaseBits] ==
              high_order[OrderBits-1:PhaseBits];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    a_before_q     <= pair_before;
    a_same_clock_q <= pair_same_clock;
  end

  // stage b: order of the step and cross terms
  function automatic logic earlier_of(logic [NumPairs-1:0] ordered, int unsigned other,
                                      int unsigned rec);
    return (other < rec) ? ordered[pair_of(other, rec)] : !ordered[pair_of(rec, other)];
  endfunction

  function automatic logic same_clock_of(logic [NumPairs-1:0] same, int unsigned other,
                                         int unsigned rec);
    return (other < rec) ? same[pair_of(other, rec)] : same[pair_of(rec, other)];
  endfunction

  logic [NumRec-1:0][RankWidth-1:0] b_rank;
  logic [NumRec-1:0][ NumCross-1:0] b_cross;

  always_comb begin
    for (int rec = 0; rec < NumRec; rec++) begin
      b_rank[rec] = '0;
      for (int other = 0; other < NumRec; other++) begin
        if (other != rec) begin
          if (a_valid_q[other] && earlier_of(a_before_q, other, rec)) begin
            b_rank[rec] = b_rank[rec] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int rec = 0; rec < NumRec; rec++) begin
      for (int term = 0; term < NumCross; term++) begin
        logic partner;
        partner = 1'b0;
        for (int other = 0; other < NumRec; other++) begin
          if (other != rec) begin
            if (a_valid_q[other] && same_clock_of(a_same_clock_q, other, rec)) begin
              partner |= hit_of(MaxComparators'(a_hits_q[other]), cross_i[term].cmp_b);
            end
          end
        end
        b_cross[rec][term] = partner && hit_of(MaxComparators'(a_hits_q[rec]), cross_i[term].cmp_a);
      end
    end
  end

  logic      [NumRec-1:0]                b_valid_q;
  pd_itime_t [NumRec-1:0]                b_itime_q;
  pd_ts_t    [NumRec-1:0]                b_ts_q;
  hits_t     [NumRec-1:0]                b_hits_q;
  logic      [NumRec-1:0][ NumCross-1:0] b_cross_q;
  logic      [NumRec-1:0][RankWidth-1:0] b_rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= '0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_itime_q <= a_itime_q;
    b_ts_q    <= a_ts_q;
    b_hits_q  <= a_hits_q;
    b_cross_q <= b_cross;
    b_rank_q  <= b_rank;
  end

  // stage c: records placed in the order they are taken
  logic      [NumRec-1:0]               c_valid;
  pd_itime_t [NumRec-1:0]               c_itime;
  pd_ts_t    [NumRec-1:0]               c_ts;
  pd_subch_t [NumRec-1:0]               c_subch;
  hits_t     [NumRec-1:0]               c_hits;
  logic      [NumRec-1:0][NumCross-1:0] c_cross;
  logic      [NumRec-1:0][  NumRec-1:0] c_src;

  always_comb begin
    c_valid = '0;
    c_itime = '0;
    c_ts    = '0;
    c_subch = '0;
    c_hits  = '0;
    c_cross = '0;
    c_src   = '0;
    for (int pos = 0; pos < NumRec; pos++) begin
      for (int rec = 0; rec < NumRec; rec++) begin
        if (b_valid_q[rec] && int'(b_rank_q[rec]) == pos) begin
          c_valid[pos] = 1'b1;
          c_itime[pos] |= b_itime_q[rec];
          c_ts[pos] |= b_ts_q[rec];
          c_subch[pos] |= 3'(rec / NumLanes);
          c_hits[pos] |= b_hits_q[rec];
          c_cross[pos] |= b_cross_q[rec];
          c_src[pos][rec] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_valid_o  <= '0;
      lane_valid_o <= '0;
    end else begin
      pos_valid_o  <= c_valid;
      lane_valid_o <= b_valid_q;
    end
  end

  // lanes in their own order as well, to meet the checker's events
  always_ff @(posedge clk_i) begin
    lane_itime_o <= b_itime_q;
    pos_itime_o  <= c_itime;
    pos_ts_o    <= c_ts;
    pos_subch_o <= c_subch;
    pos_hits_o  <= c_hits;
    pos_cross_o <= c_cross;
    pos_src_o   <= c_src;
  end

`ifndef SYNTHESIS
  // the records of a step lie within the span that the low bits order
  for (genvar rec = 0; rec < NumRec; rec++) begin : g_span
    for (genvar other = 0; other < NumRec; other++) begin : g_other
      ap_step_span :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        a_valid_q[rec] && a_valid_q[other] && a_itime_q[other] <= a_itime_q[rec]
        |-> a_itime_q[rec] - a_itime_q[other] < (pd_itime_t'(1) << SpanBits));
    end
  end

  for (genvar pos = 0; pos < NumRec; pos++) begin : g_checks
    ap_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pos_valid_o[pos] |-> $onehot(
        pos_src_o[pos]
    ));
    if (pos > 0) begin : g_order
      ap_packed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        pos_valid_o[pos] |-> pos_valid_o[pos-1]);
      ap_in_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        pos_valid_o[pos] |-> pos_itime_o[pos-1] < pos_itime_o[pos] ||
          (pos_itime_o[pos-1] == pos_itime_o[pos] && pos_subch_o[pos-1] < pos_subch_o[pos]));
    end
  end
`endif

endmodule
