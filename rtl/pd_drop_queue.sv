module pd_drop_queue #(
  parameter int unsigned Depth = 8
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              enable_rise_i,
  // only the ranks and the time span of a drop matter here
  /* verilator lint_off UNUSEDSIGNAL */
  input  pd_pkg::pd_drop_t                  drop_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  pd_pkg::pd_lanes_t                 lanes_i,
  input  pd_pkg::pd_itime_t                 released_i,
  output pd_chk_pkg::pd_barrier_t           barrier_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes      = pd_pkg::NumLanes;
  localparam int unsigned FillWidth  = $clog2(Depth + 1);

  typedef struct packed {
    logic [pd_pkg::MaxRanks-1:0] ranks;
    pd_pkg::pd_itime_t           first;
    pd_pkg::pd_itime_t           last;
  } entry_t;

  // The queue shifts towards entry 0, so the oldest drops sit in fixed
  // registers and no read pointer lies on the path into the tables.
  entry_t [Depth-1:0]      entry_q;
  logic [FillWidth-1:0]    count_q;
  logic                    poison_q;
  pd_pkg::pd_itime_t       poison_itime_q;
  pd_pkg::pd_itime_t       released_q;

  logic incoming;

  assign incoming = drop_i.valid && |drop_i.ranks;

  // A drop takes effect before the first lane that is younger than it, or at
  // the end of the clock once every older command has arrived. A drop is never
  // due in the clock that reports it, because the skid buffer was full and
  // still holds older commands, so only queued drops are candidates. Queued
  // drops lie within a few clocks of the lanes and of `released`, so the order
  // compares are narrow.
  logic [NumDrops-1:0]                   apply;
  logic [NumDrops-1:0][LaneSrcWidth-1:0] pos;

  always_comb begin
    logic earlier;
    earlier = 1'b1;
    for (int unsigned d = 0; d < NumDrops; d++) begin
      logic [OrderWidth-1:0] passed;
      pos[d] = LaneSrcWidth'(Lanes);
      for (int j = Lanes - 1; j >= 0; j--) begin
        logic [OrderWidth-1:0] diff;
        diff = lanes_i[j].itime[OrderWidth-1:0] - entry_q[d].first[OrderWidth-1:0];
        if (lanes_i[j].valid && !diff[OrderWidth-1]) begin
          pos[d] = LaneSrcWidth'(j);
        end
      end
      passed   = released_i[OrderWidth-1:0] - entry_q[d].first[OrderWidth-1:0];
      apply[d] = earlier && count_q > FillWidth'(d) && !passed[OrderWidth-1];
      earlier  = apply[d];
    end

    barrier_o       = '0;
    barrier_o.clear = enable_rise_i || poison_q;
    for (int unsigned d = 0; d < NumDrops; d++) begin
      barrier_o.drop[d].valid = apply[d];
      barrier_o.drop[d].pos   = pos[d];
      barrier_o.drop[d].ranks = apply[d] ? entry_q[d].ranks : '0;
      barrier_o.drop[d].itime = entry_q[d].first[OrderWidth-1:0];
    end
  end

  // queue
  logic [FillWidth-1:0] pops;
  logic                 overflow;

  always_comb begin
    pops = '0;
    for (int unsigned d = 0; d < NumDrops; d++) begin
      pops = pops + FillWidth'(apply[d]);
    end
    overflow = incoming && count_q - pops == FillWidth'(Depth);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q        <= '0;
      count_q        <= '0;
      poison_q       <= 1'b0;
      poison_itime_q <= '0;
      released_q     <= '0;
    end else begin
      released_q <= released_i;
      if (overflow) begin
        // every queued drop is older than the new one, so clearing all state
        // until the new one has passed covers them too
        count_q        <= '0;
        poison_q       <= 1'b1;
        poison_itime_q <= drop_i.last_itime;
      end else begin
        for (int unsigned i = 0; i < Depth; i++) begin
          entry_t next;
          next = entry_q[i];
          for (int unsigned p = 1; p <= NumDrops; p++) begin
            if (int'(pops) == p) begin
              next = i + p < Depth ? entry_q[(i+p)%Depth] : entry_q[i];
            end
          end
          if (incoming && int'(count_q) - int'(pops) == int'(i)) begin
            next.ranks = drop_i.ranks;
            next.first = drop_i.first_itime;
            next.last  = drop_i.last_itime;
          end
          entry_q[i] <= next;
        end
        count_q <= count_q + FillWidth'(incoming) - pops;
        if (poison_q && released_q > poison_itime_q) begin
          poison_q <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  ap_count_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= FillWidth'(Depth));

  // a reported drop is younger than every lane and than `released` of its clock
  for (genvar j = 0; j < Lanes; j++) begin : g_drop_order
    ap_drop_after_lane: assert property (@(posedge clk_i) disable iff (!rst_ni)
      incoming && lanes_i[j].valid |-> lanes_i[j].itime < drop_i.first_itime);
  end

  ap_drop_after_released: assert property (@(posedge clk_i) disable iff (!rst_ni)
    incoming |-> released_i < drop_i.first_itime);
`endif

endmodule
