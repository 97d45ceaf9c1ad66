module fv_merge_pair #(
  parameter int unsigned Depth    = 2,
  parameter int unsigned TimeBits = 4
) (
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic                             a_valid_i,
  input logic              [TimeBits-1:0] a_time_i,
  input logic              [         2:0] a_cls_i,
  input pd_pkg::pd_subch_t                a_subch_i,
  input logic              [TimeBits-1:0] a_bound_time_i,
  input logic                             b_valid_i,
  input logic              [TimeBits-1:0] b_time_i,
  input logic              [         2:0] b_cls_i,
  input pd_pkg::pd_subch_t                b_subch_i,
  input logic              [TimeBits-1:0] b_bound_time_i,
  input logic                             out_take_i
);

  import pd_pkg::*;

  localparam int unsigned SeqWidth = 4;
  localparam int unsigned TagWidth = $bits(pd_class_e) + $bits(pd_subch_t);
  localparam int unsigned KeyWidth = ITimeWidth + TagWidth;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [KeyWidth-1:0] key_t;
  typedef pd_itime_t itime_t;

  // Times are kept to a few low bits, so the sources run out of time after
  // 2**TimeBits CK. Every compare in the pair is as wide as the full time.
  itime_t a_itime_i;
  itime_t b_itime_i;
  itime_t a_bound_i;
  itime_t b_bound_i;

  assign a_itime_i = itime_t'(a_time_i);
  assign b_itime_i = itime_t'(b_time_i);
  assign a_bound_i = itime_t'(a_bound_time_i);
  assign b_bound_i = itime_t'(b_bound_time_i);

  // Each source numbers its records in data bits 3:0 and names itself in
  // bit 4, so the output shows a record lost, repeated or overtaken.
  seq_t    a_seq_q;
  seq_t    b_seq_q;
  seq_t    a_out_seq_q;
  seq_t    b_out_seq_q;
  pd_rec_t a_rec;
  pd_rec_t b_rec;
  logic    a_take;
  logic    b_take;
  pd_rec_t out_rec;
  itime_t  out_bound;

  always_comb begin
    a_rec           = '0;
    a_rec.valid     = a_valid_i;
    a_rec.itime     = a_itime_i;
    a_rec.cls       = pd_class_e'(a_cls_i);
    a_rec.subch     = a_subch_i;
    a_rec.data[3:0] = a_seq_q;
    b_rec           = '0;
    b_rec.valid     = b_valid_i;
    b_rec.itime     = b_itime_i;
    b_rec.cls       = pd_class_e'(b_cls_i);
    b_rec.subch     = b_subch_i;
    b_rec.data[3:0] = b_seq_q;
    b_rec.data[4]   = 1'b1;
  end

  pd_merge_pair #(
    .Depth(Depth)
  ) u_pair (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .a_rec_i    (a_rec),
    .a_bound_i  (a_bound_i),
    .a_take_o   (a_take),
    .b_rec_i    (b_rec),
    .b_bound_i  (b_bound_i),
    .b_take_o   (b_take),
    .out_rec_o  (out_rec),
    .out_bound_o(out_bound),
    .out_take_i (out_take_i)
  );

  // keys, and the lowest key that each side may still show
  key_t a_key;
  key_t b_key;
  key_t out_key;
  key_t a_low;
  key_t b_low;
  logic out_from_b;
  seq_t out_seq;

  assign a_key      = {a_itime_i, a_cls_i, a_subch_i};
  assign b_key      = {b_itime_i, b_cls_i, b_subch_i};
  assign out_key    = {out_rec.itime, out_rec.cls, out_rec.subch};
  assign a_low      = a_valid_i ? a_key : {a_bound_i, TagWidth'(0)};
  assign b_low      = b_valid_i ? b_key : {b_bound_i, TagWidth'(0)};
  assign out_from_b = out_rec.data[4];
  assign out_seq    = out_rec.data[3:0];

  // history of the sources and the output
  logic   a_pending_q;
  key_t   a_pending_key_q;
  logic   b_pending_q;
  key_t   b_pending_key_q;
  key_t   a_floor_q;
  key_t   b_floor_q;
  logic   out_taken_q;
  key_t   out_last_key_q;
  itime_t out_floor_q;
  logic   out_pending_q;
  key_t   out_pending_key_q;
  seq_t   out_pending_seq_q;
  logic   out_pending_from_b_q;
  logic   eager;
  logic   eager_q;

  // the reader takes every shown record
  assign eager = out_take_i == out_rec.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_seq_q              <= '0;
      b_seq_q              <= '0;
      a_out_seq_q          <= '0;
      b_out_seq_q          <= '0;
      a_pending_q          <= 1'b0;
      a_pending_key_q      <= '0;
      b_pending_q          <= 1'b0;
      b_pending_key_q      <= '0;
      a_floor_q            <= '0;
      b_floor_q            <= '0;
      out_taken_q          <= 1'b0;
      out_last_key_q       <= '0;
      out_floor_q          <= '0;
      out_pending_q        <= 1'b0;
      out_pending_key_q    <= '0;
      out_pending_seq_q    <= '0;
      out_pending_from_b_q <= 1'b0;
      eager_q              <= 1'b1;
    end else begin
      if (a_take) begin
        a_seq_q <= a_seq_q + 1'b1;
      end
      if (b_take) begin
        b_seq_q <= b_seq_q + 1'b1;
      end
      if (out_take_i && !out_from_b) begin
        a_out_seq_q <= a_out_seq_q + 1'b1;
      end
      if (out_take_i && out_from_b) begin
        b_out_seq_q <= b_out_seq_q + 1'b1;
      end
      a_pending_q     <= a_valid_i && !a_take;
      a_pending_key_q <= a_key;
      b_pending_q     <= b_valid_i && !b_take;
      b_pending_key_q <= b_key;
      if (a_low > a_floor_q) begin
        a_floor_q <= a_low;
      end
      if (b_low > b_floor_q) begin
        b_floor_q <= b_low;
      end
      if (out_take_i) begin
        out_taken_q    <= 1'b1;
        out_last_key_q <= out_key;
      end
      if (out_bound > out_floor_q) begin
        out_floor_q <= out_bound;
      end
      out_pending_q        <= out_rec.valid && !out_take_i;
      out_pending_key_q    <= out_key;
      out_pending_seq_q    <= out_seq;
      out_pending_from_b_q <= out_from_b;
      eager_q              <= eager;
    end
  end

  // records taken by the pair and not yet by its reader
  seq_t in_flight;

  assign in_flight = (a_seq_q - a_out_seq_q) + (b_seq_q - b_out_seq_q);

  // Lemmas on the pair's queue, which make the properties inductive: the
  // queue holds the records taken and not read, in key order, numbered on
  // from what each source has had read, and none above what a side may show.
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  pd_rec_t [Depth-1:0] queued;
  logic    [Depth-1:0] queued_valid;
  logic    [Depth-1:0] queued_ok;
  logic                queue_ok;
  seq_t                a_queued;
  seq_t                b_queued;

  always_comb begin
    a_queued = '0;
    b_queued = '0;
    for (int place = 0; place < Depth; place++) begin
      int unsigned index;
      key_t        key;
      index = int'(u_pair.u_fifo.read_ptr_q) + place;
      if (index >= Depth) begin
        index -= Depth;
      end
      queued[place] = u_pair.u_fifo.entries_q[index];
      queued_valid[place] = place < int'(u_pair.u_fifo.count_q);
      key = {queued[place].itime, queued[place].cls, queued[place].subch};
      queued_ok[place]    = queued[place].valid && queued[place].itime < itime_t'(1 << TimeBits)
        && key <= a_floor_q && key <= b_floor_q && queued[place].itime >= out_floor_q
        && (!out_taken_q || key >= out_last_key_q);
      if (place > 0) begin
        queued_ok[place] &= key >= {queued[place-1].itime, queued[place-1].cls,
          queued[place-1].subch};
      end
      if (queued[place].data[4]) begin
        queued_ok[place] &= queued[place].data[3:0] == b_out_seq_q + b_queued;
      end else begin
        queued_ok[place] &= queued[place].data[3:0] == a_out_seq_q + a_queued;
      end
      if (queued_valid[place]) begin
        if (queued[place].data[4]) begin
          b_queued++;
        end else begin
          a_queued++;
        end
      end
    end
    queue_ok = a_queued == a_seq_q - a_out_seq_q && b_queued == b_seq_q - b_out_seq_q
      && 32'(u_pair.u_fifo.count_q) <= Depth
      && u_pair.u_fifo.write_ptr_q == PtrWidth'((int'(u_pair.u_fifo.read_ptr_q)
        + int'(u_pair.u_fifo.count_q)) % Depth)
      && out_floor_q <= a_floor_q[KeyWidth-1-:ITimeWidth]
      && out_floor_q <= b_floor_q[KeyWidth-1-:ITimeWidth]
      && (!out_taken_q || (out_last_key_q <= a_floor_q && out_last_key_q <= b_floor_q))
      && (!eager_q || 32'(u_pair.u_fifo.count_q) < Depth)
      && a_floor_q < key_t'(1 << (TimeBits + TagWidth))
      && b_floor_q < key_t'(1 << (TimeBits + TagWidth));
    for (int place = 0; place < Depth; place++) begin
      queue_ok &= !queued_valid[place] || queued_ok[place];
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

  // sources: a shown record stays until taken, keys never fall below what a
  // source has shown or promised, and the reader takes only a shown record
  always_comb begin
    if (rst_ni) begin
      assume (!a_pending_q || (a_valid_i && a_key == a_pending_key_q));
      assume (!b_pending_q || (b_valid_i && b_key == b_pending_key_q));
      assume (a_low >= a_floor_q);
      assume (b_low >= b_floor_q);
      assume (!out_take_i || out_rec.valid);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!a_take || a_valid_i);
      assert (!b_take || b_valid_i);
      assert (!(out_take_i && out_taken_q) || out_key >= out_last_key_q);
      assert (!out_rec.valid || out_rec.itime >= out_floor_q);
      assert (!out_rec.valid || out_bound == out_rec.itime);
      assert (!out_take_i || out_from_b || out_seq == a_out_seq_q);
      assert (!out_take_i || !out_from_b || out_seq == b_out_seq_q);
      assert (32'(in_flight) <= Depth);
      assert (out_rec.valid || in_flight == '0);
      assert (!out_pending_q || (out_rec.valid && out_key == out_pending_key_q
        && out_seq == out_pending_seq_q && out_from_b == out_pending_from_b_q));
      assert (queue_ok);
      assert (!(eager_q && eager && a_valid_i && a_low <= b_low) || a_take);
      assert (!(eager_q && eager && b_valid_i && b_low < a_low) || b_take);
    end
  end
`else
  asm_a_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_i && !a_take |=> a_valid_i && a_key == $past(
    a_key
  ));

  asm_b_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i && !b_take |=> b_valid_i && b_key == $past(
    b_key
  ));

  asm_a_rising :
  assume property (@(posedge clk_i) disable iff (!rst_ni) a_low >= a_floor_q);

  asm_b_rising :
  assume property (@(posedge clk_i) disable iff (!rst_ni) b_low >= b_floor_q);

  asm_take_shown :
  assume property (@(posedge clk_i) disable iff (!rst_ni) out_take_i |-> out_rec.valid);

  ap_a_take_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_take |-> a_valid_i);

  ap_b_take_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> b_valid_i);

  ap_key_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_take_i && out_taken_q |-> out_key >= out_last_key_q);

  ap_bound_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_rec.valid |-> out_rec.itime >= out_floor_q);

  ap_bound_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_rec.valid |-> out_bound == out_rec.itime);

  ap_a_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_take_i && !out_from_b |-> out_seq == a_out_seq_q);

  ap_b_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_take_i && out_from_b |-> out_seq == b_out_seq_q);

  ap_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_flight) <= Depth);

  ap_nothing_hidden :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_rec.valid |-> in_flight == '0);

  ap_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_rec.valid && !out_take_i |=> out_rec.valid && out_key == $past(
    out_key
  ) && out_seq == $past(
    out_seq
  ) && out_from_b == $past(
    out_from_b
  ));

  ap_queue_lemmas :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok);

  // After a clock in which the reader took what was shown there is room, so
  // the lower side goes at once while the reader keeps up.
  ap_a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eager_q && eager && a_valid_i && a_low <= b_low |-> a_take);

  ap_b_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eager_q && eager && b_valid_i && b_low < a_low |-> b_take);
`endif

endmodule
