module tb_topk #(
  parameter int unsigned K           = 32,
  parameter int unsigned VictimDepth = 8,
  parameter bit          SignedValue = 1'b1
);

  localparam int unsigned ValueWidth = 32;
  localparam int unsigned TagWidth = 20;
  localparam int unsigned FillWidth = $clog2(K + 1);

  typedef struct packed {
    logic [ValueWidth-1:0] value;
    logic [TagWidth-1:0]   tag;
  } pair_t;

  typedef struct {
    bit     valid;
    longint value;
    longint tag;
    bit     freeze;
    bit     clear;
  } item_t;

  import "DPI-C" function chandle pd_dpi_topk_new(input int k, input int victim_depth);
  import "DPI-C" function void pd_dpi_topk_clear(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_clock(input chandle buffer, input int valid, input longint value,
                                                input longint unsigned tag, input int freeze, input int clear);
  import "DPI-C" function int pd_dpi_topk_frozen(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_ready(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_busy_pulse(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_missed_pulse(input chandle buffer);
  import "DPI-C" function int pd_dpi_topk_count(input chandle buffer);
  import "DPI-C" function void pd_dpi_topk_get(input chandle buffer, input int index, output longint value,
                                               output longint unsigned tag);
  import "DPI-C" function int pd_dpi_topk_exact_count(input chandle buffer);
  import "DPI-C" function void pd_dpi_topk_exact_get(input chandle buffer, input int index, output longint value,
                                                     output longint unsigned tag);
  import "DPI-C" function int pd_dpi_topk_inexact(input chandle buffer);
  import "DPI-C" function longint unsigned pd_dpi_topk_busy(input chandle buffer);
  import "DPI-C" function longint unsigned pd_dpi_topk_missed(input chandle buffer);

  // ports
  logic                 clk;
  logic                 rst_ni;
  logic                 in_valid;
  pair_t                in_pair;
  logic                 freeze;
  logic                 clear;
  pair_t [K-1:0]        store;
  logic [FillWidth-1:0] fill;
  logic                 frozen;
  logic                 ready;
  logic                 inexact;
  logic                 busy;
  logic                 missed;

  pd_topk #(
    .pair_t     (pair_t),
    .SignedValue(SignedValue),
    .K          (K),
    .VictimDepth(VictimDepth)
  ) dut (
    .clk_i     (clk),
    .rst_ni    (rst_ni),
    .in_valid_i(in_valid),
    .in_pair_i (in_pair),
    .freeze_i  (freeze),
    .clear_i   (clear),
    .store_o   (store),
    .fill_o    (fill),
    .frozen_o  (frozen),
    .ready_o   (ready),
    .inexact_o (inexact),
    .busy_o    (busy),
    .missed_o  (missed)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // checks
  int errors;
  int shown;
  string test_name;
  longint unsigned clocks;
  longint unsigned max_clocks;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (shown < 20) $error("clock %0d: %s", clocks, message);
      shown++;
    end
  endfunction

  function automatic longint value_of(logic [ValueWidth-1:0] bits);
    if (SignedValue) return longint'(signed'(bits));
    return longint'({32'h0, bits});
  endfunction

  // stimulus queue, one item a clock
  chandle model;
  item_t items [$];
  item_t current;
  bit model_on;
  longint unsigned busy_pulses;
  longint unsigned missed_pulses;
  longint unsigned reports;
  longint unsigned exact_reports;
  bit was_ready;

  // the model takes the clock's inputs at the edge, then the outputs show its state
  always @(posedge clk) begin
    clocks++;
    if (clocks > max_clocks) begin
      $error("watchdog: %0d clocks without the test ending", clocks);
      $finish;
    end
    if (!rst_ni) begin
      pd_dpi_topk_clear(model);
    end else if (model_on) begin
      void'(pd_dpi_topk_clock(model, int'(current.valid), current.value, longint'(current.tag),
                              int'(current.freeze), int'(current.clear)));
    end
  end

  always @(negedge clk) begin
    if (rst_ni && model_on) begin
      compare_outputs();
    end
    current = '{valid: 1'b0, value: 0, tag: 0, freeze: 1'b0, clear: 1'b0};
    if (items.size() > 0) current = items.pop_front();
    in_valid <= current.valid;
    in_pair.value <= ValueWidth'(current.value);
    in_pair.tag <= TagWidth'(current.tag);
    freeze <= current.freeze;
    clear <= current.clear;
  end

  function automatic void compare_outputs();
    int count;
    longint value;
    longint unsigned tag;
    count = pd_dpi_topk_count(model);
    check(int'(fill) == count, $sformatf("fill_o %0d, model %0d", fill, count));
    for (int i = 0; i < count && i < int'(fill); i++) begin
      pd_dpi_topk_get(model, i, value, tag);
      check(value_of(store[i].value) == value && longint'(store[i].tag) == longint'(tag),
            $sformatf("store entry %0d (%0d, 0x%0h), model (%0d, 0x%0h)", i, value_of(store[i].value),
                      store[i].tag, value, tag));
    end
    check(frozen == pd_dpi_topk_frozen(model), $sformatf("frozen_o %0b, model %0d", frozen, pd_dpi_topk_frozen(model)));
    check(ready == pd_dpi_topk_ready(model), $sformatf("ready_o %0b, model %0d", ready, pd_dpi_topk_ready(model)));
    check(inexact == pd_dpi_topk_inexact(model),
          $sformatf("inexact_o %0b, model %0d (%0d busy, %0d missed)", inexact, pd_dpi_topk_inexact(model),
                    pd_dpi_topk_busy(model), pd_dpi_topk_missed(model)));
    check(busy == pd_dpi_topk_busy_pulse(model), $sformatf("busy_o %0b, model %0d", busy, pd_dpi_topk_busy_pulse(model)));
    check(missed == pd_dpi_topk_missed_pulse(model),
          $sformatf("missed_o %0b, model %0d", missed, pd_dpi_topk_missed_pulse(model)));
    busy_pulses += longint'(busy);
    missed_pulses += longint'(missed);

    // a ready report that is not flagged is the exact top-k
    if (ready && !was_ready) begin
      reports++;
      if (!inexact) begin
        exact_reports++;
        check(int'(fill) == pd_dpi_topk_exact_count(model),
              $sformatf("report holds %0d entries, exact top-k %0d", fill, pd_dpi_topk_exact_count(model)));
        for (int i = 0; i < int'(fill) && i < pd_dpi_topk_exact_count(model); i++) begin
          pd_dpi_topk_exact_get(model, i, value, tag);
          check(value_of(store[i].value) == value && longint'(store[i].tag) == longint'(tag),
                $sformatf("report entry %0d (%0d, 0x%0h), exact (%0d, 0x%0h)", i, value_of(store[i].value),
                          store[i].tag, value, tag));
        end
      end
    end
    was_ready = ready;
  endfunction

  // stimulus helpers
  function automatic void push_pair(longint value, longint tag);
    items.push_back('{valid: 1'b1, value: value, tag: tag, freeze: 1'b0, clear: 1'b0});
  endfunction

  function automatic void push_idle(int count);
    repeat (count) items.push_back('{valid: 1'b0, value: 0, tag: 0, freeze: 1'b0, clear: 1'b0});
  endfunction

  function automatic void push_control(bit valid, longint value, longint tag, bit freeze_request, bit clear_request);
    items.push_back('{valid: valid, value: value, tag: tag, freeze: freeze_request, clear: clear_request});
  endfunction

  task automatic run_items();
    while (items.size() > 0) @(posedge clk);
    @(posedge clk);
  endtask

  // freeze, wait for the report and check it is ready in time
  task automatic freeze_and_wait(output bit got_ready);
    int waited;
    push_control(1'b0, 0, 0, 1'b1, 1'b0);
    run_items();
    waited = 0;
    while (!ready && waited < 4 * int'(K + VictimDepth) + 8) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    got_ready = ready;
    check(ready, $sformatf("no report %0d clocks after the freeze", waited));
  endtask

  task automatic clear_unit();
    push_control(1'b0, 0, 0, 1'b0, 1'b1);
    run_items();
    @(negedge clk);
    check(fill == 0 && !frozen && !inexact, "unit not empty after a clear");
  endtask

  function automatic longint random_value(int span);
    longint value;
    value = longint'($urandom_range(span - 1));
    if (SignedValue) value -= longint'(span / 2);
    return value;
  endfunction

  function automatic void report_tags(string name);
    string text;
    text = "";
    for (int i = 0; i < int'(fill); i++) text = {text, $sformatf(" 0x%0h", store[i].tag)};
    $display("%s: %0d entries, inexact %0b, tags%s", name, fill, inexact, text);
  endfunction

  // tests

  // the nine pairs of the thesis' illustrated example
  task automatic run_nine();
    longint values [9] = '{593, 989, 54, 625, 995, 5, 999, 100, 4};
    longint expect_tags [4] = '{'hFF09, 'hFF06, 'hFF03, 'hFF08};
    bit got_ready;
    for (int i = 0; i < 9; i++) push_pair(values[i], 'hFF01 + i);
    freeze_and_wait(got_ready);
    report_tags("nine pairs");
    check(fill == 4 && !inexact, $sformatf("nine pairs: %0d entries, inexact %0b", fill, inexact));
    for (int i = 0; i < 4 && i < int'(fill); i++) begin
      check(longint'(store[i].tag) == expect_tags[i],
            $sformatf("nine pairs: entry %0d tag 0x%0h, expected 0x%0h", i, store[i].tag, expect_tags[i]));
    end
  endtask

  task automatic run_best(int count);
    bit got_ready;
    for (int i = 0; i < count; i++) push_pair(i, i);
    freeze_and_wait(got_ready);
    check(fill == K && !inexact, $sformatf("best case: %0d entries, inexact %0b", fill, inexact));
    for (int i = 0; i < int'(fill); i++) begin
      check(value_of(store[i].value) == i, $sformatf("best case: entry %0d holds %0d", i, value_of(store[i].value)));
    end
    $display("best case, k = %0d, victim banks of %0d, %0d pairs at one per clock: %0d inexact events", K,
             VictimDepth, count, busy_pulses);
  endtask

  // the figure of the requirements' target: zero inexact events at k = 32, victim banks of 8
  task automatic run_worst(int count);
    bit got_ready;
    push_pair(0, 0);
    push_pair(2000000000, 1);
    for (int i = 2; i < count; i++) push_pair(2000000000 - (i - 1), i);
    freeze_and_wait(got_ready);
    $display("worst case, k = %0d, victim banks of %0d, %0d pairs at one per clock: %0d inexact events (target 0)", K,
             VictimDepth, count, busy_pulses);
    check(busy_pulses == 0, $sformatf("worst case: %0d inexact events, the target is 0", busy_pulses));
    check(!inexact, "worst case: report flagged inexact");
    check(fill == K, $sformatf("worst case: %0d entries", fill));
  endtask

  // repeats of a few pairs, including pairs equal to both ends and to middle entries
  task automatic run_equal();
    bit got_ready;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 40 * int'(K); i++) begin
        int pick;
        pick = $urandom_range(int'(K) + int'(K) / 2);
        push_pair(longint'(pick / 2) * 10, pick % 2);
        if ($urandom_range(3) == 0) push_idle(1);
      end
      freeze_and_wait(got_ready);
      for (int i = 1; i < int'(fill); i++) begin
        check(value_of(store[i-1].value) < value_of(store[i].value) ||
                (store[i-1].value == store[i].value && store[i-1].tag < store[i].tag),
              $sformatf("equal pairs: entries %0d and %0d not strictly ordered", i - 1, i));
      end
      clear_unit();
    end
  endtask

  // freeze and clear in mid-stream, and every meeting of a request with a pair
  task automatic run_freeze_clear();
    bit got_ready;
    for (int round = 0; round < 12; round++) begin
      int length;
      length = $urandom_range(8 * int'(K), 1);
      for (int i = 0; i < length; i++) push_pair(2000 - i + random_value(64), $urandom_range(255));
      case (round % 4)
        0: push_control(1'b1, random_value(1000), 7, 1'b1, 1'b0);  // pair judged with the freeze
        1: push_control(1'b1, random_value(1000), 7, 1'b0, 1'b1);  // pair discarded with the clear
        2: push_control(1'b1, random_value(1000), 7, 1'b1, 1'b1);  // the clear wins
        default: push_control(1'b0, 0, 0, 1'b1, 1'b0);
      endcase
      run_items();
      if (round % 4 == 0 || round % 4 == 3) begin
        freeze_and_wait(got_ready);
        // pairs while frozen are missed and flag the report; a second freeze changes nothing
        for (int i = 0; i < 3; i++) push_pair(random_value(1000), i);
        push_control(1'b0, 0, 0, 1'b1, 1'b0);
        push_idle(4);
        run_items();
        @(negedge clk);
        check(inexact && frozen && ready, "pairs while frozen: report not flagged, or no longer frozen");
      end
      clear_unit();
    end
    $display("freeze and clear: %0d missed pulses, %0d reports", missed_pulses, reports);
    check(missed_pulses == 6 * 3, $sformatf("expected 18 missed pairs, %0d missed pulses", missed_pulses));
  endtask

  // mixed random streams at one pair per clock
  task automatic run_random(int rounds);
    bit got_ready;
    for (int round = 0; round < rounds; round++) begin
      int length;
      int shape;
      int density;
      longint base;
      length = $urandom_range(60 * int'(K), 2 * int'(K));
      shape = $urandom_range(4);
      density = (round % 3 == 0) ? 100 : $urandom_range(100, 30);
      base = random_value(1 << 30);
      for (int i = 0; i < length; i++) begin
        longint value;
        case (shape)
          0: value = random_value(1 << 30);
          1: value = random_value(4 * int'(K));
          2: value = base - i + random_value(8);
          3: value = (i % 2) ? base - i : base + i;
          default: value = (i < 2) ? random_value(1 << 20) : base - i;
        endcase
        push_pair(value, $urandom_range(15));
        if ($urandom_range(99) >= density) push_idle($urandom_range(3, 1));
        // freezes and clears in mid-stream now and then
        if ($urandom_range(999) == 0) push_control(1'b0, 0, 0, 1'b0, 1'b1);
      end
      freeze_and_wait(got_ready);
      if ($urandom_range(3) == 0) begin
        push_pair(random_value(100), 1);
        push_idle(2);
      end
      clear_unit();
    end
    $display("random: %0d rounds, %0d reports, %0d checked exact, %0d busy, %0d missed", rounds, reports,
             exact_reports, busy_pulses, missed_pulses);
    check(exact_reports > 0, "random: no unflagged report was checked");
  endtask

  // reset in mid-stream
  task automatic run_reset();
    for (int i = 0; i < 6 * int'(K); i++) push_pair(5000 - i, i);
    repeat (3 * int'(K)) @(posedge clk);
    #2;
    rst_ni = 1'b0;
    items.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    check(fill == 0 && !frozen && !ready && !inexact && !busy && !missed, "outputs not empty in reset");
    rst_ni <= 1'b1;
    run_random(3);
  endtask

  initial begin
    int rounds;
    rst_ni = 1'b0;
    in_valid = 1'b0;
    in_pair = '0;
    freeze = 1'b0;
    clear = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20;
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 2000000;
    model = pd_dpi_topk_new(int'(K), int'(VictimDepth));
    $display("test %s: k = %0d, victim banks of %0d, %s values", test_name, K, VictimDepth,
             SignedValue ? "signed" : "unsigned");
    repeat (3) @(posedge clk);
    #1;
    rst_ni = 1'b1;
    model_on = 1'b1;
    @(posedge clk);

    case (test_name)
      "nine": run_nine();
      "best": run_best(20000);
      "worst": run_worst(100000);
      "equal": run_equal();
      "freeze_clear": run_freeze_clear();
      "random": run_random(rounds);
      "reset": run_reset();
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    repeat (4) @(posedge clk);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
