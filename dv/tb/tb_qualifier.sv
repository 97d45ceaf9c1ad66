module tb_qualifier;

  import pd_pkg::*;

  localparam pd_cfg_t Cfg = PdDefaultCfg;
  localparam int unsigned Subch = 1;
  localparam int unsigned NumFilters = 4;
  localparam int unsigned HalfPeriod = 5;

  logic                clk;
  logic                rst_n;
  logic                capture;
  pd_lanes_t           lanes;
  pd_lanes_t           kept;
  pd_ureg_req_t        ureg_req;
  logic         [31:0] rdata;

  pd_qualifier #(
      .Cfg  (Cfg),
      .Subch(Subch)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .capture_i (capture),
      .lanes_i   (lanes),
      .lanes_o   (kept),
      .ureg_req_i(ureg_req),
      .rdata_o   (rdata)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  int unsigned errors;
  int unsigned clocks;
  int unsigned passed_total;
  int unsigned filtered_total;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $error("%s", message);
  endfunction

  // filter settings as the testbench wrote them
  logic        enable [NumFilters];
  logic        exclude[NumFilters];
  logic [95:0] mask   [NumFilters];
  logic [95:0] match  [NumFilters];

  // raw record of a lane, from the trace format, never escaped
  function automatic logic [95:0] raw_of(pd_lane_t lane);
    logic [95:0] raw;
    raw        = '0;
    raw[4:0]   = lane.cmd;
    raw[5]     = lane.ap;
    raw[8:6]   = 3'(Subch);
    raw[12:9]  = lane.rank;
    raw[15:13] = lane.bg;
    raw[17:16] = lane.bank;
    if (lane.cmd inside {CMD_RD, CMD_WR}) begin
      raw[35:18] = lane.row_known ? lane.row : '0;
      raw[46:36] = lane.addr[10:0];
      raw[95]    = lane.row_known;
    end else begin
      raw[35:18] = lane.addr;
    end
    raw[94:47] = lane.ts[47:0];
    return raw;
  endfunction

  function automatic logic written(pd_lane_t lane);
    logic any_include;
    logic included;
    logic excluded;
    logic [95:0] raw;
    raw         = raw_of(lane);
    any_include = 1'b0;
    included    = 1'b0;
    excluded    = 1'b0;
    for (int index = 0; index < NumFilters; index++) begin
      logic hit;
      hit = enable[index] && ((raw ^ match[index]) & mask[index]) == '0;
      if (enable[index] && !exclude[index]) any_include = 1'b1;
      if (exclude[index]) excluded |= hit;
      else included |= hit;
    end
    return !excluded && (included || !any_include);
  endfunction

  task automatic reg_write(int unsigned word, logic [31:0] value);
    @(negedge clk);
    ureg_req.addr  = UnitAddrWidth'(word);
    ureg_req.wdata = value;
    ureg_req.write = 1'b1;
    @(negedge clk);
    ureg_req.write = 1'b0;
  endtask

  task automatic reg_read(int unsigned word, output logic [31:0] value);
    @(negedge clk);
    ureg_req.addr = UnitAddrWidth'(word);
    ureg_req.read = 1'b1;
    @(negedge clk);
    value = rdata;
    ureg_req.read = 1'b0;
  endtask

  // a filter on a field that random traffic hits often
  task automatic program_filters();
    for (int index = 0; index < NumFilters; index++) begin
      logic [95:0] field_mask;
      case ($urandom % 5)
        0: field_mask = 96'h1F;
        1: field_mask = 96'h1E00;
        2: field_mask = 96'h3E000;
        3: field_mask = 96'h1 << 95;
        default: field_mask = {$urandom, $urandom, $urandom} & {$urandom, $urandom, $urandom};
      endcase
      enable[index]  = ($urandom % 3) != 0;
      exclude[index] = $urandom % 2;
      mask[index]    = field_mask;
      match[index]   = {$urandom, $urandom, $urandom};
      if ($urandom % 2) match[index] = raw_of(random_lane());
      for (int word = 0; word < 3; word++) begin
        reg_write(32 * Subch + 8 * index + 1 + word, mask[index][32*word+:32]);
        reg_write(32 * Subch + 8 * index + 4 + word, match[index][32*word+:32]);
      end
      reg_write(32 * Subch + 8 * index, {30'd0, exclude[index], enable[index]});
    end
  endtask

  function automatic pd_lane_t random_lane();
    pd_lane_t lane;
    lane           = '0;
    lane.valid     = 1'b1;
    if ($urandom % 16 == 0) begin
      lane.cmd = pd_cmd_e'(5'($urandom_range(1) ? 0 : $urandom_range(31, 17)));
    end else begin
      lane.cmd = pd_cmd_e'(1 + $urandom % 16);
    end
    lane.ap        = $urandom % 2;
    lane.rank      = $urandom % 2;
    lane.bg        = $urandom % 8;
    lane.bank      = $urandom % 4;
    lane.addr      = AddrWidth'($urandom % 64);
    lane.row_known = $urandom % 2;
    lane.row       = RowWidth'($urandom % 16);
    return lane;
  endfunction

  pd_itime_t itime_now;

  initial begin
    logic [31:0] value;
    int unsigned expect_filtered;
    if (!$value$plusargs("clocks=%d", clocks)) clocks = 5000;
    errors          = 0;
    passed_total    = 0;
    filtered_total  = 0;
    expect_filtered = 0;
    itime_now       = 64'd500;
    rst_n           = 1'b0;
    capture         = 1'b0;
    lanes           = '0;
    ureg_req        = '0;
    for (int index = 0; index < NumFilters; index++) begin
      enable[index]  = 1'b0;
      exclude[index] = 1'b0;
      mask[index]    = '0;
      match[index]   = '0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // filter registers read back, then a hole
    program_filters();
    for (int index = 0; index < NumFilters; index++) begin
      reg_read(32 * Subch + 8 * index + 2, value);
      if (value !== mask[index][63:32]) fail("mask word 1 read back wrong");
      reg_read(32 * Subch + 8 * index, value);
      if (value !== {30'd0, exclude[index], enable[index]}) fail("filter control read back wrong");
    end
    reg_read(32 * (1 - Subch), value);
    if (value !== 0) fail("another subchannel's filter reads nonzero");

    capture = 1'b1;
    reg_write(32'h100 + Subch, 0);
    for (int clock = 0; clock < int'(clocks); clock++) begin
      pd_lane_t expected[$];
      int unsigned count;
      if (clock % 500 == 499) begin
        @(posedge clk);
        #1;
        lanes   = '0;
        capture = 1'b0;
        program_filters();
        capture = 1'b1;
      end
      @(negedge clk);
      lanes    = '0;
      expected = {};
      count    = $urandom % (NumLanes + 1);
      for (int lane = 0; lane < int'(count); lane++) begin
        itime_now += 1 + $urandom % 3;
        lanes[lane]       = random_lane();
        lanes[lane].itime = itime_now;
        lanes[lane].ts    = itime_now + 9;
        if (written(lanes[lane])) expected.push_back(lanes[lane]);
        else expect_filtered++;
      end
      #1;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lane < expected.size()) begin
          if (kept[lane] !== expected[lane])
            fail($sformatf("clock %0d lane %0d: wrong command", clock, lane));
        end else if (kept[lane].valid) begin
          fail($sformatf("clock %0d lane %0d: command that should be filtered", clock, lane));
        end
      end
      passed_total += expected.size();
    end
    @(negedge clk);
    lanes = '0;
    repeat (3) @(negedge clk);
    reg_read(32'h100 + Subch, value);
    filtered_total = value;
    if (value != expect_filtered)
      fail($sformatf("FILTERED %0d, expected %0d", value, expect_filtered));
    $display("tb_qualifier: %0d commands written, %0d filtered", passed_total, filtered_total);
    if (passed_total == 0 || filtered_total == 0)
      fail("filters never passed or never removed a command");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
