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
  localparam int unsigned OrderWidth = 16;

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

  logic   incoming;
  logic   bypass;
  entry_t head;
  logic   head_valid;

  always_comb begin
    incoming       = drop_i.valid && |drop_i.ranks;
    bypass         = count_q == '0 && incoming;
    head.ranks     = drop_i.ranks;
    head.first     = drop_i.first_itime;
    head.last      = drop_i.last_itime;
    if (!bypass) begin
      head = entry_q[head_q];
    end
    head_valid = count_q != '0 || incoming;
  end

  // a drop takes effect before the first lane that is younger than it, or at
  // the end of the clock once every older command has arrived
  logic                    apply;
  logic [LaneSrcWidth-1:0] pos;

  always_comb begin
    logic found;
    found = 1'b0;
    pos   = LaneSrcWidth'(Lanes);
    for (int j = Lanes - 1; j >= 0; j--) begin
      logic [OrderWidth-1:0] diff;
      diff = lanes_i[j].itime[OrderWidth-1:0] - head.first[OrderWidth-1:0];
      if (lanes_i[j].valid && !diff[OrderWidth-1]) begin
        found = 1'b1;
        pos   = LaneSrcWidth'(j);
      end
    end
    apply = head_valid && (found || released_i > head.last);

    barrier_o       = '0;
    barrier_o.clear = enable_rise_i || poison_q;
    barrier_o.drop  = apply;
    barrier_o.pos   = pos;
    barrier_o.ranks = apply ? head.ranks : '0;
  end

  // queue
  logic push;
  logic pop;
  logic overflow;

  assign pop      = apply && !bypass;
  assign push     = incoming && !(bypass && apply);
  assign overflow = push && !pop && count_q == (PtrWidth+1)'(Depth);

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
        if (pop) begin
          head_q <= head_q + 1'b1;
        end
        count_q <= count_q + (PtrWidth+1)'(push) - (PtrWidth+1)'(pop);
        if (poison_q && released_q > poison_itime_q) begin
          poison_q <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  ap_no_pop_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop |-> count_q != '0);
  ap_count_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= (PtrWidth+1)'(Depth));
`endif

endmodule
