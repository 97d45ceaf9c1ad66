module tb_trigger;
  import pd_pkg::*;

  localparam pd_cfg_t Cfg = PdDefaultCfg;
  localparam int NumSubch = int'(Cfg.NumSubch);
  localparam logic [15:0] Window = 16'h1000;
  localparam logic [15:0] SeqCtrl = Window + 16'h000;
  localparam logic [15:0] SeqStatus = Window + 16'h004;
  localparam logic [15:0] SeqFires = Window + 16'h008;
  localparam logic [15:0] ViolSel0 = Window + 16'h010;
  localparam int LatencyLimit = 10;

  typedef pd_slot_t [NumSubch-1:0][7:0] bundle_t;

  logic        clk;
  logic        rst_ni;
  bundle_t     tap;
  logic        trig_in;
  logic        trig_out;
  pd_apb_req_t apb_req;
  pd_apb_rsp_t apb_rsp;
  pd_axi_req_t axi_req;
  logic        irq;

  pd_top #(
    .Cfg(Cfg)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .tap_i         (tap),
    .systime_i     (64'd0),
    .systime_load_i(1'b0),
    .trig_i        (trig_in),
    .trig_o        (trig_out),
    .apb_req_i     (apb_req),
    .apb_rsp_o     (apb_rsp),
    .axi_req_o     (axi_req),
    .axi_rsp_i     ('0),
    .irq_o         (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // edge count and trig_o as sampled at each edge
  longint unsigned edge_count;
  longint unsigned last_rise;
  int              fires_seen;
  logic            trig_prev;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    trig_prev  <= trig_out;
    if (trig_out && !trig_prev) begin
      last_rise = edge_count;
    end
    if (trig_out) fires_seen++;
    if (edge_count > 200000) begin
      $error("watchdog: test did not end");
      $finish;
    end
  end

  int errors;

  // the sequencer's last trigger record, read at the trace path's input
  pd_rec_t last_rec;

  always @(posedge clk) begin
    if (dut.seq_trig_rec.valid) begin
      last_rec <= dut.seq_trig_rec;
    end
  end

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  // APB
  task automatic apb_transfer(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit slverr);
    #1;
    apb_req.paddr   <= address;
    apb_req.pwrite  <= write;
    apb_req.pwdata  <= wdata;
    apb_req.pstrb   <= 4'hF;
    apb_req.pprot   <= 3'b000;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
    end
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit slverr;
    apb_transfer(1'b1, address, wdata, rdata, slverr);
    check(!slverr, $sformatf("write to 0x%04h answered with PSLVERR", address));
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] rdata);
    bit slverr;
    apb_transfer(1'b0, address, '0, rdata, slverr);
    check(!slverr, $sformatf("read of 0x%04h answered with PSLVERR", address));
  endtask

  // register helpers
  function automatic logic [15:0] cmp_reg(int index, int word);
    return Window + 16'h100 + 16'(32 * index + 4 * word);
  endfunction

  function automatic logic [15:0] state_reg(int index, int word);
    return Window + 16'h800 + 16'(64 * index + 4 * word);
  endfunction

  // comparator on command code and rank, any subchannel
  task automatic set_comparator(int index, int cmd, int rank);
    apb_write(cmp_reg(index, 0), 32'h0000_1E1F);
    apb_write(cmp_reg(index, 1), 32'h0);
    apb_write(cmp_reg(index, 2), 32'h0);
    apb_write(cmp_reg(index, 3), 32'(cmd) | (32'(rank) << 9));
    apb_write(cmp_reg(index, 6), 32'h8);
  endtask

  task automatic set_branch(int state, int branch, logic [31:0] select, logic [31:0] cond,
                            int count, logic [31:0] action);
    apb_write(state_reg(state, 4 * branch + 0), select);
    apb_write(state_reg(state, 4 * branch + 1), cond);
    apb_write(state_reg(state, 4 * branch + 2), 32'(count));
    apb_write(state_reg(state, 4 * branch + 3), action);
  endtask

  task automatic clear_states();
    for (int state = 0; state < int'(Cfg.TrigStates); state++) begin
      for (int word = 0; word < 10; word++) begin
        apb_write(state_reg(state, word), 32'h0);
      end
    end
  endtask

  localparam logic [31:0] CondCmp = 32'h1;
  localparam logic [31:0] CondViol = 32'h2;
  localparam logic [31:0] CondExt = 32'h400;
  localparam logic [31:0] ActFire = 32'h10;
  localparam logic [31:0] ActRecord = 32'h20;

  task automatic arm();
    apb_write(SeqCtrl, 32'h1);
  endtask

  task automatic disarm();
    apb_write(SeqCtrl, 32'h0);
    repeat (12) @(posedge clk);
  endtask

  function automatic pd_slot_t slot(int cmd, int rank, int bg, int bank, int addr);
    pd_slot_t value;
    value       = '0;
    value.valid = 1'b1;
    value.cmd   = pd_cmd_e'(cmd);
    value.rank  = 4'(rank);
    value.bg    = 3'(bg);
    value.bank  = 2'(bank);
    value.addr  = 18'(addr);
    return value;
  endfunction

  // drives one bundle for one clock and returns the edge that samples it
  task automatic send(input bundle_t bundle, output longint unsigned sample_edge);
    @(negedge clk);
    tap = bundle;
    @(posedge clk);
    sample_edge = edge_count;
    @(negedge clk);
    tap = '0;
  endtask

  // waits for trig_o and returns the clocks from the sampling edge to the edge that raises it
  task automatic expect_fire(input longint unsigned sample_edge, input string name,
                             output int latency);
    int fires_before;
    fires_before = fires_seen;
    latency = -1;
    for (int wait_edges = 0; wait_edges < 20; wait_edges++) begin
      @(posedge clk);
      #1;
      if (fires_seen > fires_before) begin
        latency = int'(last_rise - sample_edge) - 1;
        break;
      end
    end
    check(latency >= 0, $sformatf("%s: trig_o did not rise", name));
    check(latency <= LatencyLimit, $sformatf("%s: trig_o rose after %0d clocks", name, latency));
  endtask

  task automatic expect_no_fire(input string name);
    int fires_before;
    fires_before = fires_seen;
    repeat (20) @(posedge clk);
    check(fires_seen == fires_before, $sformatf("%s: trig_o rose", name));
  endtask

  localparam int Act = 1;
  localparam int Rd = 2;
  localparam int PrePb = 6;

  initial begin
    bundle_t         bundle;
    longint unsigned sample_edge;
    logic     [31:0] value;
    int              latency;
    int              cmd_latency;
    int              viol_latency;
    int              ext_latency;
    int              burst_latency;

    errors     = 0;
    fires_seen = 0;
    edge_count = 0;
    last_rise  = 0;
    tap        = '0;
    trig_in    = 1'b0;
    apb_req    = '0;
    rst_ni     = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_ni = 1'b1;
    repeat (4) @(posedge clk);

    // two steps inside one clock: PREpb then ACT of rank 0 on subchannel 0
    set_comparator(0, PrePb, 0);
    set_comparator(1, Act, 0);
    set_branch(0, 0, 32'h1, CondCmp, 1, 32'h1);
    set_branch(1, 0, 32'h2, CondCmp, 1, ActFire | ActRecord | 32'h0);
    arm();
    repeat (4) @(posedge clk);
    bundle       = '0;
    bundle[0][0] = slot(PrePb, 0, 0, 0, 0);
    bundle[0][4] = slot(Act, 0, 0, 0, 7);
    send(bundle, sample_edge);
    expect_fire(sample_edge, "one-clock sequence", cmd_latency);
    // SEQ_FIRES counts the step five clocks after trig_o rises
    repeat (5) @(posedge clk);
    apb_read(SeqFires, value);
    check(value == 32'd1, $sformatf("SEQ_FIRES reads %0d, expected 1", value));
    check(last_rec.valid && last_rec.cls == CLS_TRIGGER && last_rec.data[15:8] == 8'd1 &&
          last_rec.data[23:16] == 8'd1 && last_rec.data[31:24] == 8'd0 &&
          last_rec.data[87:80] == 8'd0 && last_rec.data[95:88] == 8'd0 &&
          last_rec.itime[2:0] == 3'd4 && last_rec.data[79:32] == last_rec.ts[47:0] &&
          last_rec.ts == last_rec.itime,
          $sformatf("trigger record 0x%032h at %0d", last_rec.data[127:0], last_rec.itime));
    apb_read(SeqStatus, value);
    check(value[3:0] == 4'd0 && value[4], $sformatf("SEQ_STATUS reads 0x%0h", value));
    disarm();

    // the same commands in the other order do not fire
    arm();
    repeat (4) @(posedge clk);
    bundle       = '0;
    bundle[0][0] = slot(Act, 0, 0, 0, 7);
    bundle[0][4] = slot(PrePb, 0, 0, 0, 0);
    send(bundle, sample_edge);
    expect_no_fire("reversed one-clock sequence");
    apb_read(SeqStatus, value);
    check(value[3:0] == 4'd1, $sformatf("SEQ_STATUS state %0d, expected 1", value[3:0]));

    // a write while armed is ignored and flagged
    apb_write(cmp_reg(0, 3), 32'h1234);
    apb_read(cmp_reg(0, 3), value);
    check(value == 32'(PrePb), $sformatf("comparator match changed while armed: 0x%0h", value));
    apb_read(SeqStatus, value);
    check(value[5], "SEQ_STATUS.ignored not set");
    disarm();

    // across subchannels at one phase: subchannel 0 is taken first
    arm();
    repeat (4) @(posedge clk);
    bundle       = '0;
    bundle[0][2] = slot(Act, 0, 0, 0, 7);
    bundle[1][2] = slot(PrePb, 0, 0, 0, 0);
    send(bundle, sample_edge);
    expect_no_fire("ACT on subchannel 0 before PREpb on subchannel 1");
    disarm();
    arm();
    repeat (4) @(posedge clk);
    bundle       = '0;
    bundle[0][2] = slot(PrePb, 0, 0, 0, 0);
    bundle[1][2] = slot(Act, 0, 0, 0, 7);
    send(bundle, sample_edge);
    expect_fire(sample_edge, "PREpb on subchannel 0 then ACT on subchannel 1", latency);
    disarm();

    // occurrence count of three, reached inside one clock
    clear_states();
    set_branch(0, 0, 32'h1, CondCmp, 3, ActFire);
    arm();
    repeat (4) @(posedge clk);
    bundle       = '0;
    bundle[0][0] = slot(PrePb, 0, 0, 0, 0);
    bundle[0][2] = slot(PrePb, 0, 0, 1, 0);
    send(bundle, sample_edge);
    expect_no_fire("two of three occurrences");
    bundle       = '0;
    bundle[1][1] = slot(PrePb, 0, 0, 0, 0);
    bundle[1][3] = slot(PrePb, 0, 0, 1, 0);
    send(bundle, sample_edge);
    expect_fire(sample_edge, "third occurrence", latency);
    disarm();

    // external trigger as a clock condition
    clear_states();
    set_branch(0, 0, 32'h0, CondExt, 1, ActFire);
    arm();
    repeat (4) @(posedge clk);
    @(negedge clk);
    trig_in = 1'b1;
    @(posedge clk);
    sample_edge = edge_count;
    @(negedge clk);
    trig_in = 1'b0;
    expect_fire(sample_edge, "trig_i", ext_latency);
    disarm();

    // violation event: RD 8 CK after the ACT with tRCD = 20
    clear_states();
    apb_write(16'h0010, 32'h4);
    apb_write(16'h0200, 32'd20);
    apb_write(ViolSel0, 32'(1) << R_RCD);
    set_branch(0, 0, 32'h0, CondViol, 1, ActFire);
    arm();
    repeat (4) @(posedge clk);
    bundle       = '0;
    bundle[0][0] = slot(Act, 0, 0, 0, 5);
    send(bundle, sample_edge);
    bundle       = '0;
    bundle[0][0] = slot(Rd, 0, 0, 0, 3);
    send(bundle, sample_edge);
    expect_fire(sample_edge, "tRCD violation", viol_latency);
    disarm();

    // Four tRCD violations in one clock on subchannel 0, behind a PREpb that breaks no rule, so the violating
    // RDs take lanes 1 to 4. The third of them fires.
    clear_states();
    set_branch(0, 0, 32'h0, CondViol, 3, ActFire | ActRecord);
    arm();
    repeat (4) @(posedge clk);
    bundle = '0;
    for (int group = 0; group < 4; group++) bundle[0][2*group] = slot(Act, 0, group, 1, 9);
    send(bundle, sample_edge);
    bundle       = '0;
    bundle[0][0] = slot(PrePb, 1, 0, 0, 0);
    for (int group = 0; group < 4; group++) bundle[0][2*group+1] = slot(Rd, 0, group, 1, 3);
    send(bundle, sample_edge);
    expect_fire(sample_edge, "third of four tRCD violations in one clock", burst_latency);
    // the record reaches the trace path three clocks after trig_o rises
    repeat (5) @(posedge clk);
    check(last_rec.valid && last_rec.cls == CLS_TRIGGER && last_rec.itime[2:0] == 3'd5,
          $sformatf("violation burst: trigger record at phase %0d, expected the RD at phase 5", last_rec.itime[2:0]));
    disarm();

    // timeout of five clocks after arming
    clear_states();
    apb_write(state_reg(0, 8), 32'd5);
    apb_write(state_reg(0, 9), ActFire | 32'h2);
    arm();
    sample_edge = edge_count;
    repeat (20) @(posedge clk);
    apb_read(SeqStatus, value);
    check(value[3:0] == 4'd2, $sformatf("timeout: state %0d, expected 2", value[3:0]));
    disarm();

    $display("trigger latency: command %0d clocks, violation %0d clocks, trig_i %0d clocks, third of four violations in one clock %0d clocks (target %0d)",
             cmd_latency, viol_latency, ext_latency, burst_latency, LatencyLimit);
    if (errors == 0) begin
      $display("PASS tb_trigger");
    end else begin
      $error("FAIL tb_trigger: %0d errors", errors);
    end
    $finish;
  end

endmodule
