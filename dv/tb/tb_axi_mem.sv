module tb_axi_mem #(
  parameter type         req_t          = pd_pkg::pd_axi_req_t,
  parameter type         rsp_t          = pd_pkg::pd_axi_rsp_t,
  parameter int unsigned DataWidth      = 256,
  parameter int unsigned MaxOutstanding = 32,
  parameter int unsigned MaxBeats       = 16
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  req_t req_i,
  output rsp_t rsp_o
);

  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned BeatSize = $clog2(BeatBytes);
  localparam int unsigned SlotBytes = MaxBeats * BeatBytes;
  localparam int unsigned PageBytes = 4096;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    longint unsigned index;
    longint unsigned clock;
    bit              early_end;
  } burst_t;

  typedef struct {
    logic [DataWidth-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic                 last;
  } beat_t;

  typedef struct {
    logic [3:0]      id;
    logic [1:0]      resp;
    longint unsigned due;
    longint unsigned bytes;
  } answer_t;

  // settings, written by the test
  int unsigned aw_stall_percent;
  int unsigned w_stall_percent;
  int unsigned b_stall_percent;
  int unsigned b_latency_min;
  int unsigned b_latency_max;
  bit hold_aw;
  bit hold_w;
  bit hold_b;
  longint error_burst = -1;
  logic [1:0] error_resp = 2'b10;

  // ring of the capture, and the software read position in bytes since its start
  longint unsigned ring_base;
  longint unsigned ring_size;
  bit fifo_mode;
  bit ring_started;
  longint unsigned read_bytes;

  // results, read by the test
  longint unsigned bursts;
  longint unsigned short_bursts;
  longint unsigned early_bursts;
  longint unsigned beats;
  longint unsigned answers;
  longint unsigned error_answers;
  longint unsigned issued_bytes;
  longint unsigned acked_bytes;
  longint unsigned protocol_errors;
  longint unsigned last_beat_clock;
  int unsigned outstanding;
  int unsigned max_outstanding;
  bit stopped;
  longint unsigned clock;
  burst_t burst_log[$];

  // memory, one byte an entry
  logic [7:0] mem[longint unsigned];

  // in flight
  burst_t address_queue[$];
  beat_t beat_queue[$];
  answer_t answer_queue[$];
  int unsigned beat_in_burst;
  longint unsigned next_addr;
  bit late_aw_allowed;

  logic aw_ready;
  logic w_ready;
  logic b_valid;
  logic [3:0] b_id;
  logic [1:0] b_resp;
  longint unsigned b_bytes;

  always_comb begin
    rsp_o          = '0;
    rsp_o.aw_ready = aw_ready;
    rsp_o.w_ready  = w_ready;
    rsp_o.b_valid  = b_valid;
    rsp_o.b.id     = b_id;
    rsp_o.b.resp   = b_resp;
  end

  function automatic void fail(string message);
    protocol_errors++;
    $error("axi memory: %s", message);
  endfunction

  function automatic bit stall(int unsigned percent);
    return percent != 0 && $urandom_range(99) < percent;
  endfunction

  // a capture start: the first burst goes to the ring base
  function automatic void start_ring(longint unsigned base, longint unsigned size, bit fifo);
    ring_base       = base;
    ring_size       = size;
    fifo_mode       = fifo;
    ring_started    = 1'b1;
    read_bytes      = 0;
    next_addr       = base;
    issued_bytes    = 0;
    acked_bytes     = 0;
    stopped         = 1'b0;
    bursts          = 0;
    short_bursts    = 0;
    early_bursts    = 0;
    beats           = 0;
    answers         = 0;
    error_answers   = 0;
    max_outstanding = outstanding;
    burst_log.delete();
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  function automatic bit [7:0] read_byte(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic bit is_written(longint unsigned addr);
    return mem.exists(addr);
  endfunction

  function automatic bit [511:0] read_line(longint unsigned addr);
    bit [511:0] line;
    for (int i = 0; i < 64; i++) line[8*i+:8] = read_byte(addr + longint'(i));
    return line;
  endfunction

  // checks on an accepted address
  function automatic void check_address(burst_t burst, pd_pkg::pd_axi_ax_t aw);
    longint unsigned bytes;
    string where;
    bytes = longint'(burst.len + 1) * BeatBytes;
    where = $sformatf("burst %0d at 0x%0h of %0d beats", burst.index, burst.addr, burst.len + 1);
    if (aw.burst != BurstIncr) fail($sformatf("%s is of type %0d, not INCR", where, aw.burst));
    if (aw.size != 3'(BeatSize)) fail($sformatf("%s has size %0d", where, aw.size));
    if (aw.lock) fail($sformatf("%s is locked", where));
    if (aw.id != '0) fail($sformatf("%s has ID %0d", where, aw.id));
    if (aw.cache != CacheBufferable || aw.prot != '0 || aw.qos != '0 || aw.region != '0) begin
      fail($sformatf(
           "%s has cache %b prot %b qos %0d region %0d", where, aw.cache, aw.prot, aw.qos, aw.region
           ));
    end
    if (burst.len + 1 > MaxBeats) fail($sformatf("%s is too long", where));
    if (bytes % 64 != 0) fail($sformatf("%s carries part of a line", where));
    if (burst.addr % BeatBytes != 0) fail($sformatf("%s is not aligned to the bus width", where));
    if (burst.addr / PageBytes != (burst.addr + bytes - 1) / PageBytes) begin
      fail($sformatf("%s crosses a 4 KiB boundary", where));
    end
    if (burst.addr / SlotBytes != (burst.addr + bytes - 1) / SlotBytes) begin
      fail($sformatf("%s leaves its burst slot", where));
    end
    if (ring_size != 0 && (burst.addr < ring_base || burst.addr + bytes > ring_base + ring_size)) begin
      fail($sformatf("%s leaves the ring at 0x%0h of 0x%0h bytes", where, ring_base, ring_size));
    end
    if (ring_size != 0 && burst.addr != next_addr) begin
      fail($sformatf("%s does not follow the last burst, which ended at 0x%0h", where, next_addr));
    end
    if (fifo_mode && issued_bytes + bytes > read_bytes + ring_size) begin
      fail($sformatf(
           "%s overwrites unread data (%0d bytes issued, %0d read)", where, issued_bytes, read_bytes
           ));
    end
    if (stopped) begin
      if (late_aw_allowed) late_aw_allowed = 1'b0;
      else fail($sformatf("%s is issued after an error response", where));
    end
    next_addr = burst.addr + bytes;
    if (ring_size != 0 && next_addr == ring_base + ring_size) next_addr = ring_base;
    issued_bytes += bytes;
  endfunction

  // write data to its burst, in address order
  function automatic void match_beats();
    while (address_queue.size() != 0 && beat_queue.size() != 0) begin
      burst_t burst;
      beat_t beat;
      longint unsigned addr;
      bit final_beat;
      string where;
      burst = address_queue[0];
      beat = beat_queue.pop_front();
      addr = burst.addr + longint'(beat_in_burst) * BeatBytes;
      final_beat = beat_in_burst == burst.len;
      for (int i = 0; i < BeatBytes; i++) begin
        if (beat.strb[i]) mem[addr+longint'(i)] = beat.data[8*i+:8];
      end
      where = $sformatf("burst %0d beat %0d of %0d", burst.index, beat_in_burst, burst.len + 1);
      if (beat.strb != '1) fail($sformatf("%s has strobes 0x%0h", where, beat.strb));
      if (beat.last != final_beat) fail($sformatf("%s has WLAST %0d", where, beat.last));
      beats++;
      beat_in_burst++;
      if (final_beat || beat.last) begin
        answer_t answer;
        answer.id    = 4'(0);
        answer.resp  = longint'(burst.index) == error_burst ? error_resp : RespOkay;
        answer.due   = clock + longint'($urandom_range(b_latency_max, b_latency_min));
        answer.bytes = longint'(burst.len + 1) * BeatBytes;
        answer_queue.push_back(answer);
        void'(address_queue.pop_front());
        beat_in_burst = 0;
      end
    end
  endfunction

  // channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
      b_id     <= '0;
      b_resp   <= RespOkay;
      b_bytes  <= 0;
      address_queue.delete();
      beat_queue.delete();
      answer_queue.delete();
      beat_in_burst = 0;
      outstanding   = 0;
      ring_started  = 1'b0;
      ring_size     = 0;
      fifo_mode     = 1'b0;
      stopped       = 1'b0;
    end else begin
      int unsigned counted;
      bit offer;
      clock++;

      // address
      if (req_i.aw_valid && aw_ready) begin
        burst_t burst;
        burst.addr      = longint'(req_i.aw.addr);
        burst.len       = int'(req_i.aw.len);
        burst.index     = bursts;
        burst.clock     = clock;
        burst.early_end = (burst.addr + longint'(burst.len + 1) * BeatBytes) % SlotBytes != 0;
        check_address(burst, req_i.aw);
        address_queue.push_back(burst);
        burst_log.push_back(burst);
        bursts++;
        if (burst.len + 1 < MaxBeats) short_bursts++;
        if (burst.early_end) early_bursts++;
        outstanding++;
      end

      // a burst counts from the clock in which its AWVALID rises
      counted = outstanding + ((req_i.aw_valid && !aw_ready) ? 1 : 0);
      if (counted > max_outstanding) max_outstanding = counted;
      if (counted > MaxOutstanding) fail($sformatf("%0d bursts outstanding", counted));

      // data
      if (req_i.w_valid && w_ready) begin
        beat_t beat;
        beat.data = req_i.w.data;
        beat.strb = req_i.w.strb;
        beat.last = req_i.w.last;
        beat_queue.push_back(beat);
        last_beat_clock = clock;
      end
      match_beats();

      // response
      if (b_valid && req_i.b_ready) begin
        answers++;
        if (b_resp != RespOkay) begin
          error_answers++;
          if (!stopped) late_aw_allowed = req_i.aw_valid && !aw_ready;
          stopped = 1'b1;
        end else if (!stopped) begin
          acked_bytes += b_bytes;
        end
        if (outstanding == 0) fail("response handshake with no burst outstanding");
        else outstanding--;
        b_valid <= 1'b0;
      end
      offer = answer_queue.size() != 0 && answer_queue[0].due <= clock;
      if ((!b_valid || req_i.b_ready) && offer && !hold_b && !stall(b_stall_percent)) begin
        answer_t answer;
        answer = answer_queue.pop_front();
        b_valid <= 1'b1;
        b_id    <= answer.id;
        b_resp  <= answer.resp;
        b_bytes <= answer.bytes;
      end

      if (req_i.ar_valid || req_i.r_ready) fail("ARVALID or RREADY high at a write-only manager");
      if (ring_started && !req_i.b_ready) fail("BREADY low during an AXI capture");

      aw_ready <= !hold_aw && !stall(aw_stall_percent);
      w_ready  <= !hold_w && !stall(w_stall_percent);
    end
  end

  // verilog_format: off
  // manager side as the subordinate sees it
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.aw_valid && !aw_ready |=> req_i.aw_valid && $stable(req_i.aw))
  else fail("AWVALID dropped or AW changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.w_valid && !w_ready |=> req_i.w_valid && $stable(req_i.w))
  else fail("WVALID dropped or W changed before WREADY");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({req_i.aw_valid, req_i.w_valid, req_i.b_ready, req_i.ar_valid, req_i.r_ready}))
  else fail("a valid or ready of the manager is unknown");

  a_aw_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.aw_valid |-> !$isunknown(req_i.aw))
  else fail("AW unknown while AWVALID is high");

  a_w_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.w_valid |-> !$isunknown({req_i.w.last, req_i.w.strb}))
  else fail("WLAST or WSTRB unknown while WVALID is high");

  a_idle_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !req_i.aw_valid && !req_i.w_valid && !req_i.ar_valid)
  else fail("a valid is high in reset");

  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding <= MaxOutstanding)
  else fail("more bursts outstanding than allowed");

  // own response channel
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid && !req_i.b_ready |=> b_valid && $stable(b_resp) && $stable(b_id))
  else fail("BVALID dropped before BREADY");
  // verilog_format: on

endmodule
