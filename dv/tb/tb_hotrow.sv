// Bring-up of pd_hotrow against the space-saving rule of the specification,
// entry by entry. Plusargs: clocks, keys (distinct rows drawn from), rate (%
// of lanes that carry an ACT), window (clocks).
module tb_hotrow;

  import pd_pkg::*;
  import pd_stats_pkg::*;

  // long enough for the readout of all 64 entries inside one half clock
  localparam int unsigned HalfPeriod = 100;

  logic               clk;
  logic               rst_n;
  logic               enable;
  pd_lanes_t          lanes;
  logic               close;
  logic               dump;
  logic        [ 5:0] read_index;
  pd_hot_key_t        read_key;
  logic        [23:0] read_count;
  logic               closed_inexact;
  logic        [ 2:0] drop_inc;

  int                 errors;

  pd_hotrow u_hotrow (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .lanes_i         (lanes),
      .close_i         (close),
      .dump_i          (dump),
      .read_index_i    (read_index),
      .read_key_o      (read_key),
      .read_count_o    (read_count),
      .closed_inexact_o(closed_inexact),
      .drop_inc_o      (drop_inc)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // model
  pd_hot_key_t queue                [         $];
  pd_hot_key_t keys                 [HotEntries];
  int unsigned counts               [HotEntries];
  pd_hot_key_t closed_keys          [HotEntries];
  int unsigned closed_counts        [HotEntries];
  bit          inexact;
  bit          closed_inexact_model;
  int          drops_model;
  int          drops_seen;

  function automatic void apply(pd_hot_key_t key);
    int unsigned least;
    int          chosen;
    for (int entry = 0; entry < HotEntries; entry++) begin
      if (counts[entry] != 0 && keys[entry] == key) begin
        counts[entry]++;
        return;
      end
    end
    least  = counts[0];
    chosen = 0;
    for (int entry = 1; entry < HotEntries; entry++) begin
      if (counts[entry] < least) begin
        least  = counts[entry];
        chosen = entry;
      end
    end
    keys[chosen]   = key;
    counts[chosen] = least + 1;
  endfunction

  function automatic void clear_table();
    foreach (counts[entry]) counts[entry] = 0;
    inexact = 1'b0;
  endfunction

  // one clock of the model: takes from the queue as it stood, then arrivals
  function automatic void model_clock();
    int taken;
    taken = (queue.size() >= 2) ? 2 : queue.size();
    for (int index = 0; index < taken; index++) apply(queue[index]);
    for (int index = 0; index < taken; index++) void'(queue.pop_front());
  endfunction

  function automatic void model_arrivals(int occupancy);
    int room;
    room = ActQueueDepth - occupancy;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lanes[lane].valid && lanes[lane].cmd == CMD_ACT) begin
        pd_hot_key_t key;
        key = '{
            rank: lanes[lane].rank,
            bg: lanes[lane].bg,
            bank: lanes[lane].bank,
            row: lanes[lane].addr
        };
        if (room > 0) begin
          queue.push_back(key);
          room--;
        end else begin
          drops_model++;
          inexact = 1'b1;
        end
      end
    end
  endfunction

  // Opening sequence: 64 keys counted to 2, all but the last then to 4, and
  // two new keys in one clock. The first takes the only entry at the minimum
  // while none is one above it, and the second takes the same entry again, so
  // the minimum moves by two in one clock.
  localparam int unsigned DirectedClocks = 4 * HotEntries + 4;

  function automatic pd_lanes_t directed_lanes(int clock);
    pd_lanes_t result;
    int        key;
    result = '0;
    key    = -1;
    if (clock < 2 * HotEntries) begin
      key = clock % HotEntries;
    end else if (clock < 4 * HotEntries - 2) begin
      key = (clock - 2 * HotEntries) % (HotEntries - 1);
    end else if (clock == 4 * HotEntries - 2) begin
      result[1].valid = 1'b1;
      result[1].cmd   = CMD_ACT;
      result[1].addr  = 18'(HotEntries + 1);
      key             = HotEntries;
    end
    if (key >= 0) begin
      result[0].valid = 1'b1;
      result[0].cmd   = CMD_ACT;
      result[0].addr  = 18'(key);
    end
    return result;
  endfunction

  task automatic check_closed(int window);
    for (int entry = 0; entry < HotEntries; entry++) begin
      read_index = 6'(entry);
      #1;
      if (read_count !== 24'(closed_counts[entry]) ||
          (closed_counts[entry] != 0 && read_key !== closed_keys[entry])) begin
        errors++;
        $error("window %0d entry %0d: %h count %0d, expected %h count %0d", window, entry,
               read_key, read_count, closed_keys[entry], closed_counts[entry]);
      end
    end
    if (closed_inexact !== closed_inexact_model) begin
      errors++;
      $error("window %0d: inexact %b, expected %b", window, closed_inexact, closed_inexact_model);
    end
  endtask

  initial begin
    int clocks;
    int key_span;
    int rate;
    int window_length;
    int in_window;
    int window;
    bit check_due;
    if (!$value$plusargs("clocks=%d", clocks)) clocks = 20000;
    if (!$value$plusargs("keys=%d", key_span)) key_span = 90;
    if (!$value$plusargs("rate=%d", rate)) rate = 30;
    if (!$value$plusargs("window=%d", window_length)) window_length = 700;
    errors      = 0;
    drops_model = 0;
    drops_seen  = 0;
    window      = 0;
    check_due   = 1'b0;
    in_window   = 0;
    rst_n       = 1'b0;
    enable      = 1'b0;
    lanes       = '0;
    close       = 1'b0;
    dump        = 1'b0;
    read_index  = '0;
    clear_table();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;
    enable = 1'b1;
    for (int clock = 0; clock < clocks; clock++) begin
      int occupancy;
      int burst;
      // drive this clock
      burst = ($urandom_range(0, 99) < 5) ? 100 : rate;
      lanes = directed_lanes(clock);
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (clock >= DirectedClocks && $urandom_range(0, 99) < burst) begin
          lanes[lane].valid = 1'b1;
          lanes[lane].cmd   = ($urandom_range(0, 3) == 0) ? CMD_RD : CMD_ACT;
          lanes[lane].rank  = 4'($urandom_range(0, 1));
          lanes[lane].bg    = 3'($urandom_range(0, 1));
          lanes[lane].addr  = 18'($urandom_range(0, key_span));
        end
      end
      in_window++;
      close = in_window == window_length;
      dump = close && ($urandom_range(0, 3) != 0);

      // the model's view of the same clock
      occupancy = queue.size();
      model_clock();
      model_arrivals(occupancy);
      @(posedge clk);
      #1;
      // refusals are counted in the clock after the lanes
      drops_seen += int'(drop_inc);
      if (close) begin
        if (dump) begin
          closed_keys          = keys;
          closed_counts        = counts;
          closed_inexact_model = inexact;
        end
        clear_table();
        in_window = 0;
      end
      @(negedge clk);
      // the closed table is read from the second clock after its close
      if (check_due) check_closed(window - 1);
      check_due = close && dump;
      if (close) window++;
    end
    if (drops_seen != drops_model) begin
      errors++;
      $error("%0d ACTs refused, expected %0d", drops_seen, drops_model);
    end
    $display("tb_hotrow: %0d windows, %0d ACTs refused", window, drops_model);
    if (errors != 0) $fatal(1, "tb_hotrow: %0d errors", errors);
    $display("tb_hotrow: PASS");
    $finish;
  end

endmodule
