// Blocked and grouped against serial composition of the sequencer's
// end-of-step table, on random steps of the minimum, default and maximum
// build. Each build compares the forms it can take: the blocked form needs two
// blocks, and the maximum build never takes the grouped one.
module tb_trig_table;

  import pd_pkg::*;
  import pd_trig_pkg::*;

  localparam int unsigned Steps = 3000;
  // settings hold for a stretch of steps, and the table reads them for
  // three clocks after a step's conditions
  localparam int unsigned Stretch = 24;
  localparam int unsigned Settle = 4;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned compared = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $error("%s", what);
    end
  endtask

  // one build: stimulus, its forms and the comparison
  `define TABLE_FORMS(NAME, CFG, MIN_PATH, BLOCKED, GROUPED) \
  localparam int unsigned NAME``Pos = CFG.NumSubch * NumLanes + 1; \
  localparam int unsigned NAME``PosWidth = $clog2(NAME``Pos + 1); \
  localparam int unsigned NAME``ResultWidth = 5 * NAME``PosWidth + StateWidth + 2; \
  logic [NAME``Pos-1:0][MaxStates-1:0][NumBranches-1:0] NAME``_cond; \
  logic [NAME``Pos-1:0][MaxStates-1:0][NumBranches-1:0][NAME``PosWidth-1:0] NAME``_prefix; \
  logic [MaxStates-1:0][NumBranches-1:0] NAME``_ok; \
  logic [MaxStates-1:0][NumBranches-1:0][NAME``PosWidth:0] NAME``_occ; \
  logic [MaxStates-1:0][NumBranches:0][MaxStates-1:0] NAME``_next; \
  pd_trig_state_t [MaxStates-1:0][NumBranches:0] NAME``_target; \
  logic [MaxStates-1:0][NumBranches:0] NAME``_fire; \
  logic [MaxStates-1:0][NumBranches:0] NAME``_write; \
  logic [NAME``Pos-1:0][MaxStates-1:0][NAME``ResultWidth-1:0] NAME``_serial_result; \
  logic [NAME``Pos-1:0][MaxStates-1:0][NAME``ResultWidth-1:0] NAME``_blocked_result; \
  logic [NAME``Pos-1:0][MaxStates-1:0][NAME``PosWidth+1:0] NAME``_serial_exit; \
  logic [NAME``Pos-1:0][MaxStates-1:0][NAME``PosWidth+1:0] NAME``_blocked_exit; \
  logic [NAME``Pos-1:0][MaxStates-1:0][NAME``ResultWidth-1:0] NAME``_grouped_result; \
  logic [NAME``Pos-1:0][MaxStates-1:0][NAME``PosWidth+1:0] NAME``_grouped_exit; \
  int unsigned NAME``_longest = 0; \
  int unsigned NAME``_long_steps = 0; \
  pd_trig_table #(.Cfg(CFG), .Form(TableSerial)) u_``NAME``_serial ( \
      .clk_i       (clk), \
      .cond_i      (NAME``_cond), \
      .prefix_i    (NAME``_prefix), \
      .counter_ok_i(NAME``_ok), \
      .occ_i       (NAME``_occ), \
      .next_i      (NAME``_next), \
      .fire_i      (NAME``_fire), \
      .write_i     (NAME``_write), \
      .result_o    (NAME``_serial_result), \
      .exit_o      (NAME``_serial_exit) \
  ); \
  if (BLOCKED) begin : g_``NAME``_blocked \
    pd_trig_table #(.Cfg(CFG), .Form(TableBlocked)) u_blocked ( \
        .clk_i       (clk), \
        .cond_i      (NAME``_cond), \
        .prefix_i    (NAME``_prefix), \
        .counter_ok_i(NAME``_ok), \
        .occ_i       (NAME``_occ), \
        .next_i      (NAME``_next), \
        .fire_i      (NAME``_fire), \
        .write_i     (NAME``_write), \
        .result_o    (NAME``_blocked_result), \
        .exit_o      (NAME``_blocked_exit) \
    ); \
  end else begin : g_``NAME``_no_blocked \
    assign NAME``_blocked_result = NAME``_serial_result; \
    assign NAME``_blocked_exit   = NAME``_serial_exit; \
  end \
  if (GROUPED) begin : g_``NAME``_grouped \
    pd_trig_table #(.Cfg(CFG), .Form(TableGrouped)) u_grouped ( \
        .clk_i       (clk), \
        .cond_i      (NAME``_cond), \
        .prefix_i    (NAME``_prefix), \
        .counter_ok_i(NAME``_ok), \
        .occ_i       (NAME``_occ), \
        .next_i      (NAME``_next), \
        .fire_i      (NAME``_fire), \
        .write_i     (NAME``_write), \
        .result_o    (NAME``_grouped_result), \
        .exit_o      (NAME``_grouped_exit) \
    ); \
  end else begin : g_``NAME``_no_grouped \
    assign NAME``_grouped_result = NAME``_serial_result; \
    assign NAME``_grouped_exit   = NAME``_serial_exit; \
  end \
  task automatic NAME``_settings(); \
    NAME``_next = '0; \
    for (int state = 0; state < MaxStates; state++) begin \
      for (int take = 0; take <= NumBranches; take++) begin \
        NAME``_target[state][take] = pd_trig_state_t'($urandom_range(CFG.TrigStates - 1)); \
        NAME``_next[state][take][NAME``_target[state][take]] = 1'b1; \
        NAME``_fire[state][take] = $urandom_range(99) < 15; \
        NAME``_write[state][take] = NAME``_fire[state][take] || $urandom_range(99) < 30; \
      end \
      for (int branch = 0; branch < NumBranches; branch++) begin \
        int unsigned pick; \
        pick = $urandom_range(99); \
        NAME``_occ[state][branch] = (pick < 55) ? 1 : (pick < 80) ? 2 : (pick < 92) ? \
            $urandom_range(6, 3) : (pick < 97) ? $urandom_range(NAME``Pos, 7) : 2 * NAME``Pos - 1; \
      end \
    end \
  endtask \
  task automatic NAME``_step(int unsigned density); \
    for (int state = 0; state < MaxStates; state++) begin \
      for (int branch = 0; branch < NumBranches; branch++) begin \
        logic [NAME``PosWidth-1:0] running; \
        running = '0; \
        NAME``_ok[state][branch] = $urandom_range(99) < 92; \
        for (int pos = 0; pos < NAME``Pos; pos++) begin \
          NAME``_cond[pos][state][branch] = $urandom_range(99) < density; \
          running = running + NAME``_cond[pos][state][branch]; \
          NAME``_prefix[pos][state][branch] = running; \
        end \
      end \
    end \
  endtask \
  function automatic int unsigned NAME``_path_length(); \
    int unsigned longest; \
    longest = 0; \
    for (int start = 0; start < NAME``Pos; start++) begin \
      for (int state = 0; state < CFG.TrigStates; state++) begin \
        int unsigned length; \
        int unsigned pos; \
        int unsigned current; \
        logic [NAME``PosWidth+1:0] first; \
        length = 0; \
        pos = start; \
        current = state; \
        first = NAME``_serial_exit[pos][current]; \
        while (!first[NAME``PosWidth+1]) begin \
          current = NAME``_target[current][first[NAME``PosWidth]]; \
          pos = first[NAME``PosWidth-1:0]; \
          length++; \
          first = NAME``_serial_exit[pos][current]; \
        end \
        if (length > longest) begin \
          longest = length; \
        end \
      end \
    end \
    return longest; \
  endfunction \
  task automatic NAME``_compare(); \
    int unsigned length; \
    for (int pos = 0; pos < NAME``Pos; pos++) begin \
      for (int state = 0; state < MaxStates; state++) begin \
        if ((BLOCKED) && NAME``_serial_result[pos][state] !== NAME``_blocked_result[pos][state]) begin \
          fail($sformatf("%s: result after position %0d in state %0d: serial %h, blocked %h", \
                         `"NAME`", pos, state, NAME``_serial_result[pos][state], \
                         NAME``_blocked_result[pos][state])); \
        end \
        if ((BLOCKED) && NAME``_serial_exit[pos][state] !== NAME``_blocked_exit[pos][state]) begin \
          fail($sformatf("%s: first exit after position %0d in state %0d differs", \
                         `"NAME`", pos, state)); \
        end \
        if ((GROUPED) && NAME``_serial_result[pos][state] !== NAME``_grouped_result[pos][state]) begin \
          fail($sformatf("%s: result after position %0d in state %0d: serial %h, grouped %h", \
                         `"NAME`", pos, state, NAME``_serial_result[pos][state], \
                         NAME``_grouped_result[pos][state])); \
        end \
        if ((GROUPED) && NAME``_serial_exit[pos][state] !== NAME``_grouped_exit[pos][state]) begin \
          fail($sformatf("%s: grouped first exit after position %0d in state %0d differs", \
                         `"NAME`", pos, state)); \
        end \
      end \
    end \
    length = NAME``_path_length(); \
    if (length > NAME``_longest) begin \
      NAME``_longest = length; \
    end \
    if (length >= (MIN_PATH)) begin \
      NAME``_long_steps++; \
    end \
  endtask \
  task automatic NAME``_report(); \
    $display("%s: longest path %0d exits, %0d compared steps with at least %0d", `"NAME`", \
             NAME``_longest, NAME``_long_steps, MIN_PATH); \
    if (NAME``_longest < (MIN_PATH)) begin \
      fail($sformatf("%s: no step had a path of %0d exits", `"NAME`", MIN_PATH)); \
    end \
  endtask

  `TABLE_FORMS(tiny, PdMinCfg, 4, 0, 1)
  `TABLE_FORMS(small, PdDefaultCfg, 8, 1, 1)
  `TABLE_FORMS(large, PdMaxCfg, 24, 1, 0)

  initial begin
    int unsigned held;
    int unsigned density;
    held = 0;
    tiny_settings();
    small_settings();
    large_settings();
    density = 50;
    for (int step = 0; step < Steps; step++) begin
      if (step % Stretch == 0) begin
        tiny_settings();
        small_settings();
        large_settings();
        held = 0;
        density = $urandom_range(95, 20);
      end
      tiny_step(density);
      small_step(density);
      large_step(density);
      @(posedge clk);
      #1;
      held++;
      if (held > Settle) begin
        tiny_compare();
        small_compare();
        large_compare();
        compared++;
      end
    end
    tiny_report();
    small_report();
    large_report();
    $display("%0d steps compared", compared);
    if (errors == 0) begin
      $display("PASS tb_trig_table");
    end else begin
      $error("FAIL tb_trig_table: %0d errors", errors);
    end
    $finish;
  end

endmodule
