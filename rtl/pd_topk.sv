module pd_topk #(
    parameter type pair_t = pd_stats_pkg::pd_margin_pair_t,
    parameter bit SignedValue = 1'b1,
    parameter int unsigned K = 32,
    parameter int unsigned VictimDepth = 8,
    localparam int unsigned FillWidth = $clog2(K + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    input  pair_t                 in_pair_i,
    input  logic                  freeze_i,
    input  logic                  clear_i,
    output pair_t [        K-1:0] store_o,
    output logic  [FillWidth-1:0] fill_o,
    output logic                  frozen_o,
    output logic                  ready_o,
    output logic                  inexact_o,
    output logic                  busy_o,
    output logic                  missed_o
);

  localparam int unsigned PairWidth = $bits(pair_t);
  localparam int unsigned BankCountWidth = $clog2(VictimDepth + 1);

  typedef logic [PairWidth-1:0] key_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [BankCountWidth-1:0] bank_count_t;

  // The value sits in the upper bits of the pair, so a signed value compares
  // as unsigned once its sign bit is inverted.
  function automatic key_t key_of(pair_t pair);
    return key_t'(pair) ^ {SignedValue, {(PairWidth - 1) {1'b0}}};
  endfunction

  typedef enum logic [1:0] {
    PlaceNone,
    PlaceFront,
    PlaceBack,
    PlaceVictim
  } place_e;

  // store
  pair_t       [          K-1:0] store_q;
  pair_t       [          K-1:0] store_d;
  logic        [          K-1:0] used_q;
  logic        [          K-1:0] used_d;
  fill_t                         fill_q;
  fill_t                         fill_d;
  pair_t                         largest_q;
  pair_t                         largest_d;

  // victim banks, the draining bank shifts toward entry 0
  pair_t       [VictimDepth-1:0] filling_q;
  pair_t       [VictimDepth-1:0] filling_d;
  pair_t       [VictimDepth-1:0] draining_q;
  pair_t       [VictimDepth-1:0] draining_d;
  bank_count_t                   filling_count_q;
  bank_count_t                   filling_count_d;
  bank_count_t                   draining_count_q;
  bank_count_t                   draining_count_d;

  // control
  logic                          frozen_q;
  logic                          inexact_q;
  logic                          busy_q;
  logic                          missed_q;

  // fast path
  logic                          take;
  logic                          empty;
  logic                          full;
  key_t                          in_key;
  key_t                          smallest_key;
  key_t                          largest_key;
  place_e                        place;
  logic                          busy;
  logic                          missed;

  assign take         = in_valid_i && !frozen_q && !clear_i;
  assign missed       = in_valid_i && frozen_q && !clear_i;
  assign empty        = fill_q == '0;
  assign full         = fill_q == fill_t'(K);
  assign in_key       = key_of(in_pair_i);
  assign smallest_key = key_of(store_q[0]);
  assign largest_key  = key_of(largest_q);

  always_comb begin
    place = PlaceNone;
    if (!take) begin
      place = PlaceNone;
    end else if (empty) begin
      place = PlaceBack;
    end else if (in_key == smallest_key || in_key == largest_key) begin
      place = PlaceNone;
    end else if (full && in_key > largest_key) begin
      place = PlaceNone;
    end else if (in_key < smallest_key) begin
      place = PlaceFront;
    end else if (in_key > largest_key) begin
      place = PlaceBack;
    end else begin
      place = PlaceVictim;
    end
  end

  assign busy = (place == PlaceVictim) && (filling_count_q == bank_count_t'(VictimDepth));

  // victim insertion
  // below[i] marks the store entries under the drained pair, a thermometer
  // because the store is sorted, so its position needs no search.
  pair_t         drained;
  key_t          drained_key;
  logic          drain;
  logic  [K-1:0] below;
  logic  [K-1:0] equal;
  logic          insert;

  assign drain       = draining_count_q != '0;
  assign drained     = draining_q[0];
  assign drained_key = key_of(drained);

  always_comb begin
    for (int entry = 0; entry < K; entry++) begin
      below[entry] = used_q[entry] && key_of(store_q[entry]) < drained_key;
      equal[entry] = used_q[entry] && key_of(store_q[entry]) == drained_key;
    end
  end

  assign insert = drain && !(|equal);

  // next store
  // Slot i takes the old entry i, i-1 or i-2, the drained pair or the new
  // pair. The new pair goes first or last, the drained pair in between, and
  // anything pushed past entry K-1 leaves.
  logic front;
  logic back;

  assign front = place == PlaceFront;
  assign back  = place == PlaceBack;

  for (genvar slot = 0; slot < K; slot++) begin : g_slot
    // the same slot before a front placement shifts everything up by one
    pair_t here;
    pair_t prev;
    logic  below_here;
    logic  below_prev;
    logic  at_fill;
    logic  past_fill;

    if (slot == 0) begin : g_first
      assign here       = front ? in_pair_i : store_q[0];
      assign prev       = in_pair_i;
      assign below_here = front ? 1'b1 : below[0];
      assign below_prev = 1'b1;
      assign at_fill    = !used_q[0];
      assign past_fill  = 1'b0;
    end else if (slot == 1) begin : g_second
      assign here       = front ? store_q[0] : store_q[1];
      assign prev       = front ? in_pair_i : store_q[0];
      assign below_here = front ? below[0] : below[1];
      assign below_prev = front ? 1'b1 : below[0];
      assign at_fill    = !used_q[1] && used_q[0];
      assign past_fill  = !used_q[0];
    end else begin : g_other
      assign here       = front ? store_q[slot-1] : store_q[slot];
      assign prev       = front ? store_q[slot-2] : store_q[slot-1];
      assign below_here = front ? below[slot-1] : below[slot];
      assign below_prev = front ? below[slot-2] : below[slot-1];
      assign at_fill    = !used_q[slot] && used_q[slot-1];
      assign past_fill  = !used_q[slot-1] && used_q[slot-2];
    end

    always_comb begin
      store_d[slot] = here;
      if (insert && !below_here && below_prev) begin
        store_d[slot] = drained;
      end else if (insert && !below_prev) begin
        store_d[slot] = prev;
      end
      if (back && (insert ? past_fill : at_fill)) begin
        store_d[slot] = in_pair_i;
      end
    end
  end

  always_comb begin
    automatic int unsigned grown = int'(fill_q) + int'(insert) + int'(front || back);
    fill_d = (grown > K) ? fill_t'(K) : fill_t'(grown);
    for (int slot = 0; slot < K; slot++) begin
      used_d[slot] = slot < grown;
    end
  end

  // Only a back placement or a full store moves the largest entry. A drained
  // pair lies below the largest entry whenever the store is not full.
  always_comb begin
    largest_d = largest_q;
    if (fill_d == fill_t'(K)) begin
      largest_d = store_d[K-1];
    end else if (back) begin
      largest_d = in_pair_i;
    end
  end

  // victim banks
  logic        write_victim;
  logic        swap;
  bank_count_t filled;
  bank_count_t remaining;

  assign write_victim = (place == PlaceVictim) && !busy;
  assign filled = filling_count_q + bank_count_t'(write_victim);
  assign remaining = draining_count_q - bank_count_t'(drain);
  assign swap         = (remaining == '0) &&
                        (filled == bank_count_t'(VictimDepth) || (frozen_q && filled != '0));

  always_comb begin
    filling_d = filling_q;
    if (write_victim) begin
      for (int entry = 0; entry < VictimDepth; entry++) begin
        if (filling_count_q == bank_count_t'(entry)) begin
          filling_d[entry] = in_pair_i;
        end
      end
    end

    draining_d = draining_q;
    if (swap) begin
      draining_d = filling_d;
    end else if (drain) begin
      for (int entry = 0; entry < VictimDepth - 1; entry++) begin
        draining_d[entry] = draining_q[entry+1];
      end
    end

    filling_count_d  = swap ? '0 : filled;
    draining_count_d = swap ? filled : remaining;
  end

  // registers
  always_ff @(posedge clk_i) begin
    store_q    <= store_d;
    largest_q  <= largest_d;
    filling_q  <= filling_d;
    draining_q <= draining_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q           <= '0;
      fill_q           <= '0;
      filling_count_q  <= '0;
      draining_count_q <= '0;
      frozen_q         <= 1'b0;
      inexact_q        <= 1'b0;
      busy_q           <= 1'b0;
      missed_q         <= 1'b0;
    end else begin
      busy_q   <= busy;
      missed_q <= missed;
      if (clear_i) begin
        used_q           <= '0;
        fill_q           <= '0;
        filling_count_q  <= '0;
        draining_count_q <= '0;
        frozen_q         <= 1'b0;
        inexact_q        <= 1'b0;
      end else begin
        used_q           <= used_d;
        fill_q           <= fill_d;
        filling_count_q  <= filling_count_d;
        draining_count_q <= draining_count_d;
        frozen_q         <= frozen_q || freeze_i;
        inexact_q        <= inexact_q || busy || missed;
      end
    end
  end

  assign store_o   = store_q;
  assign fill_o    = fill_q;
  assign frozen_o  = frozen_q;
  assign ready_o   = frozen_q && filling_count_q == '0 && draining_count_q == '0;
  assign inexact_o = inexact_q;
  assign busy_o    = busy_q;
  assign missed_o  = missed_q;

`ifndef SYNTHESIS
  initial begin
    assert (K >= 4 && K <= 64);
    assert (VictimDepth >= 2 && VictimDepth <= 8);
    assert ($bits(in_pair_i.value) + $bits(in_pair_i.tag) == PairWidth);
  end

  for (genvar entry = 1; entry < K; entry++) begin : g_sorted
    ap_sorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) used_q[entry] |-> key_of(
        store_q[entry-1]
    ) < key_of(
        store_q[entry]
    ));
  end

  ap_used_matches_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    used_q == K'((65'(1) << fill_q) - 65'(1)));

  ap_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(fill_q) <= K);

  ap_bank_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(filling_count_q) <= VictimDepth && int'(draining_count_q) <= VictimDepth);

  ap_largest_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_q != '0 |-> largest_q == store_q[fill_q-1'b1]);

  ap_victim_above_smallest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert |-> below[0]);

  ap_victim_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert && !full |-> drained_key < largest_key);

  // one pair and one insertion per clock keep a bank free
  ap_never_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy);

  ap_no_victim_when_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frozen_q |-> !write_victim);

  ap_ready_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_o && !clear_i |=> ready_o && $stable(
      fill_q
  ));
`endif

endmodule
