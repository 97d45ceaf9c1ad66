module pd_drop_queue #(
  parameter pd_pkg::pd_cfg_t Cfg   = pd_pkg::PdDefaultCfg,
  parameter int unsigned     Depth = 8
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         enable_rise_i,
  // only the ranks and the time span of a drop matter here
  /* verilator lint_off UNUSEDSIGNAL */
  input  pd_pkg::pd_drop_t                             drop_i,
  input  pd_pkg::pd_lanes_t                            lanes_i,
  input  pd_pkg::pd_itime_t                            released_i,
  input  pd_pkg::pd_itime_t   [Cfg.NumRanks-1:0]       deadline_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output pd_chk_pkg::pd_barrier_t                      barrier_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes     = pd_pkg::NumLanes;
  localparam int unsigned Ranks     = Cfg.NumRanks;
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  localparam int unsigned PhaseBits = $clog2(pd_pkg::PhasesPerClock);

  typedef logic [OrderWidth-1:0] order_t;

  typedef struct packed {
    logic [Ranks-1:0]              ranks;
    pd_pkg::pd_phase_t [Ranks-1:0] first_phase;
    order_t                        first;
  } entry_t;

  // Queued drops and the spans below lie within a few clocks of the lanes and
  // of `released`, so their times are kept and compared in the low bits.
  function automatic logic not_before(order_t a, order_t b);
    order_t diff;
    diff = a - b;
    return !diff[OrderWidth-1];
  endfunction

  // A drop is applied as a whole at its first command, but each rank's part is
  // placed against the rank's deadline at that rank's own first command. No
  // kept command lies between the two, so both sit before the same lane.
  function automatic order_t rank_first(logic [OrderWidth-1:PhaseBits] tap_clock, pd_pkg::pd_phase_t phase);
    return {tap_clock, phase};
  endfunction

  // position of the first lane younger than a drop; no lane shares its CK
  function automatic pd_hit_t place(order_t itime);
    pd_hit_t          result;
    logic [Lanes-1:0] younger;
    for (int unsigned j = 0; j < Lanes; j++) begin
      younger[j] = lanes_i[j].valid && not_before(order_t'(lanes_i[j].itime), itime);
    end
    for (int unsigned j = 0; j < Lanes; j++) begin
      result[j] = younger[j];
      for (int unsigned i = 0; i < j; i++) begin
        result[j] = result[j] && !younger[i];
      end
    end
    result[Lanes] = younger == '0;
    return result;
  endfunction

  // The queue shifts towards entry 0, so the oldest drops sit in fixed
  // registers and no read pointer lies on the path into the tables. A drop
  // that finds the queue full goes to the span of each rank it hits, which
  // holds the rank unknown from its first such drop to its last.
  entry_t [Depth-1:0]     entry_q;
  logic [FillWidth-1:0]   count_q;
  logic [Ranks-1:0]       span_valid_q;
  logic [Ranks-1:0]       span_open_q;
  order_t [Ranks-1:0]     span_first_q;
  order_t [Ranks-1:0]     span_last_q;

  order_t released;
  logic   incoming;

  assign released = order_t'(released_i);
  assign incoming = drop_i.valid && |drop_i.ranks[Ranks-1:0];

  // Every queued drop that `released` has reached is applied in this clock,
  // before the first lane that is younger than it, or at the end of the clock.
  // A drop is never due in the clock that reports it, because the skid buffer
  // was full and still holds older commands.
  logic [Depth-1:0]            apply;
  pd_hit_t [Depth-1:0]         entry_pos;
  logic [Depth-1:0][Ranks-1:0] entry_late;
  logic [Depth-1:0]            reached;

  always_comb begin
    for (int unsigned d = 0; d < Depth; d++) begin
      reached[d] = count_q > FillWidth'(d) && not_before(released, entry_q[d].first);
    end
    for (int unsigned d = 0; d < Depth; d++) begin
      apply[d] = 1'b1;
      for (int unsigned i = 0; i <= d; i++) begin
        apply[d] = apply[d] && reached[i];
      end
    end
    for (int unsigned d = 0; d < Depth; d++) begin
      entry_pos[d] = place(entry_q[d].first);
      for (int unsigned r = 0; r < Ranks; r++) begin
        order_t rank_time;
        rank_time        = rank_first(entry_q[d].first[OrderWidth-1:PhaseBits], entry_q[d].first_phase[r]);
        entry_late[d][r] = rank_time != order_t'(deadline_i[r]) && not_before(rank_time, order_t'(deadline_i[r]));
      end
    end
  end

  // spans
  logic [Ranks-1:0] span_start;
  logic [Ranks-1:0] span_end;
  pd_hit_t [Ranks-1:0] span_mask;
  pd_hit_t [Ranks-1:0] span_head;
  logic [Ranks-1:0] span_late;

  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      pd_hit_t from;
      pd_hit_t to;
      logic    covered;
      span_start[r] = span_valid_q[r] && !span_open_q[r] && not_before(released, span_first_q[r]);
      span_end[r]   = span_valid_q[r] && not_before(released, span_last_q[r]);
      span_late[r]  = span_first_q[r] != order_t'(deadline_i[r]) &&
                      not_before(span_first_q[r], order_t'(deadline_i[r]));
      from          = span_open_q[r] ? pd_hit_t'(1) : place(span_first_q[r]);
      to            = span_end[r] ? place(span_last_q[r]) : pd_hit_t'(1) << Lanes;
      span_head[r]  = span_start[r] ? from : '0;
      covered        = 1'b0;
      span_mask[r]  = '0;
      for (int unsigned p = 0; p <= Lanes; p++) begin
        covered       = covered || from[p];
        span_mask[r][p] = covered && (span_open_q[r] || span_start[r]);
        covered       = covered && !to[p];
      end
    end
  end

  // barrier
  always_comb begin
    barrier_o       = '0;
    barrier_o.clear = enable_rise_i;
    for (int unsigned r = 0; r < Ranks; r++) begin
      for (int unsigned d = 0; d < Depth; d++) begin
        if (apply[d] && entry_q[d].ranks[r]) begin
          if (entry_late[d][r]) begin
            barrier_o.late[r] = barrier_o.late[r] | entry_pos[d];
          end else begin
            barrier_o.early[r] = barrier_o.early[r] | entry_pos[d];
          end
        end
      end
      if (span_late[r]) begin
        barrier_o.late[r]  = barrier_o.late[r] | span_head[r];
        barrier_o.early[r] = barrier_o.early[r] | (span_mask[r] & ~span_head[r]);
      end else begin
        barrier_o.early[r] = barrier_o.early[r] | span_mask[r];
      end
    end
  end

  // queue
  logic [FillWidth-1:0] pops;
  logic                 overflow;

  always_comb begin
    pops = '0;
    for (int unsigned d = 0; d < Depth; d++) begin
      pops = pops + FillWidth'(apply[d]);
    end
    overflow = incoming && count_q - pops == FillWidth'(Depth);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Depth; i++) begin
        entry_t next;
        next = entry_q[i];
        for (int unsigned p = 1; p <= Depth; p++) begin
          if (int'(pops) == p) begin
            next = i + p < Depth ? entry_q[(i+p)%Depth] : entry_q[i];
          end
        end
        if (incoming && !overflow && int'(count_q) - int'(pops) == int'(i)) begin
          next.ranks       = drop_i.ranks[Ranks-1:0];
          next.first_phase = drop_i.first_phase[Ranks-1:0];
          next.first       = order_t'(drop_i.first_itime);
        end
        entry_q[i] <= next;
      end
      count_q <= count_q + FillWidth'(incoming && !overflow) - pops;
    end
  end

  // A span ends in the clock in which `released` reaches its last drop. An
  // overflowing drop extends the rank's span, or starts a new one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_valid_q <= '0;
      span_open_q  <= '0;
      span_first_q <= '0;
      span_last_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < Ranks; r++) begin
        if (overflow && drop_i.ranks[r]) begin
          if (span_valid_q[r] && !span_end[r]) begin
            span_open_q[r] <= span_open_q[r] || span_start[r];
          end else begin
            span_valid_q[r] <= 1'b1;
            span_open_q[r]  <= 1'b0;
            span_first_q[r] <= rank_first(drop_i.first_itime[OrderWidth-1:PhaseBits], drop_i.first_phase[r]);
          end
          span_last_q[r] <= order_t'(drop_i.last_itime);
        end else if (span_end[r]) begin
          span_valid_q[r] <= 1'b0;
          span_open_q[r]  <= 1'b0;
        end else if (span_start[r]) begin
          span_open_q[r] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  ap_count_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= FillWidth'(Depth));

  // queued drops stay in time order
  for (genvar d = 1; d < Depth; d++) begin : g_entry_order
    ap_entry_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q > FillWidth'(d) |-> entry_q[d].first != entry_q[d-1].first &&
                                   not_before(entry_q[d].first, entry_q[d-1].first));
  end

  for (genvar r = 0; r < Ranks; r++) begin : g_span
    ap_span_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
      span_valid_q[r] |-> not_before(span_last_q[r], span_first_q[r]));

    ap_span_open: assert property (@(posedge clk_i) disable iff (!rst_ni)
      span_open_q[r] |-> span_valid_q[r]);
  end

  // a reported drop is younger than every lane and than `released` of its clock
  for (genvar j = 0; j < Lanes; j++) begin : g_drop_order
    ap_drop_after_lane: assert property (@(posedge clk_i) disable iff (!rst_ni)
      incoming && lanes_i[j].valid |-> lanes_i[j].itime < drop_i.first_itime);
  end

  ap_drop_after_released: assert property (@(posedge clk_i) disable iff (!rst_ni)
    incoming |-> released_i < drop_i.first_itime);
`endif

endmodule
