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
  localparam int unsigned PtrWidth   = $clog2(Depth);

  typedef struct packed {
    logic [pd_pkg::MaxRanks-1:0] ranks;
    pd_pkg::pd_itime_t           first;
    pd_pkg::pd_itime_t           last;
  } entry_t;

  entry_t [Depth-1:0]  entry_q;
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [PtrWidth:0]   count_q;
  logic                poison_q;
  pd_pkg::pd_itime_t   poison_itime_q;
  pd_pkg::pd_itime_t   released_q;

  // the oldest drops, with the incoming one behind the queued ones
  logic                          incoming;
  entry_t [NumDrops-1:0]         cand;
  logic [NumDrops-1:0]           cand_valid;
  logic [NumDrops-1:0]           cand_queued;

  always_comb begin
    incoming = drop_i.valid && |drop_i.ranks;
    for (int unsigned d = 0; d < NumDrops; d++) begin
      cand[d]        = entry_q[head_q + PtrWidth'(d)];
      cand_valid[d]  = count_q > (PtrWidth+1)'(d);
      cand_queued[d] = cand_valid[d];
      if (count_q == (PtrWidth+1)'(d) && incoming) begin
        cand[d].ranks = drop_i.ranks;
        cand[d].first = drop_i.first_itime;
        cand[d].last  = drop_i.last_itime;
        cand_valid[d] = 1'b1;
      end
    end
  end

  // A drop takes effect before the first lane that is younger than it, or at
  // the end of the clock once every older command has arrived.
  logic [NumDrops-1:0]                   apply;
  logic [NumDrops-1:0][LaneSrcWidth-1:0] pos;

  always_comb begin
    logic earlier;
    earlier = 1'b1;
    for (int unsigned d = 0; d < NumDrops; d++) begin
      logic found;
      found  = 1'b0;
      pos[d] = LaneSrcWidth'(Lanes);
      for (int j = Lanes - 1; j >= 0; j--) begin
        logic [OrderWidth-1:0] diff;
        diff = lanes_i[j].itime[OrderWidth-1:0] - cand[d].first[OrderWidth-1:0];
        if (lanes_i[j].valid && !diff[OrderWidth-1]) begin
          found  = 1'b1;
          pos[d] = LaneSrcWidth'(j);
        end
      end
      apply[d] = earlier && cand_valid[d] && (found || released_i >= cand[d].first);
      earlier  = apply[d];
    end

    barrier_o       = '0;
    barrier_o.clear = enable_rise_i || poison_q;
    for (int unsigned d = 0; d < NumDrops; d++) begin
      barrier_o.drop[d].valid = apply[d];
      barrier_o.drop[d].pos   = pos[d];
      barrier_o.drop[d].ranks = apply[d] ? cand[d].ranks : '0;
      barrier_o.drop[d].itime = cand[d].first[OrderWidth-1:0];
    end
  end

  // queue
  logic [PtrWidth:0] pops;
  logic              push;
  logic              overflow;

  always_comb begin
    pops = '0;
    push = incoming;
    for (int unsigned d = 0; d < NumDrops; d++) begin
      if (apply[d] && cand_queued[d]) begin
        pops = pops + 1'b1;
      end
      if (apply[d] && !cand_queued[d]) begin
        push = 1'b0;
      end
    end
    overflow = push && count_q - pops == (PtrWidth+1)'(Depth);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q        <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      poison_q       <= 1'b0;
      poison_itime_q <= '0;
      released_q     <= '0;
    end else begin
      released_q <= released_i;
      if (overflow) begin
        // every queued drop is older than the new one, so clearing all state
        // until the new one has passed covers them too
        head_q         <= '0;
        tail_q         <= '0;
        count_q        <= '0;
        poison_q       <= 1'b1;
        poison_itime_q <= drop_i.last_itime;
      end else begin
        if (push) begin
          entry_q[tail_q].ranks <= drop_i.ranks;
          entry_q[tail_q].first <= drop_i.first_itime;
          entry_q[tail_q].last  <= drop_i.last_itime;
          tail_q                <= tail_q + 1'b1;
        end
        head_q  <= head_q + PtrWidth'(pops);
        count_q <= count_q + (PtrWidth+1)'(push) - pops;
        if (poison_q && released_q > poison_itime_q) begin
          poison_q <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  ap_no_pop_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pops <= count_q);
  ap_count_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= (PtrWidth+1)'(Depth));
`endif

endmodule
