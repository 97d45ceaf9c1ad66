module pd_axi_drain #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg,
  parameter type axi_req_t = pd_pkg::pd_axi_req_t,
  parameter type axi_rsp_t = pd_pkg::pd_axi_rsp_t
) (
  input  logic                         clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                         rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  pd_pkg::pd_ureg_req_t         ureg_req_i,
  output pd_pkg::pd_ureg_rsp_t         ureg_rsp_o,
  input  logic                         axi_mode_i,
  input  logic                         start_i,
  input  logic                         capturing_i,
  input  logic                 [ 19:0] write_line_i,
  input  logic                         open_dirty_i,
  input  logic                         clamped_i,
  output logic                         fifo_mode_o,
  output logic                 [ 17:0] ring_blocks_o,
  output logic                         stage_valid_o,
  output logic                 [ 19:0] stage_line_o,
  input  logic                         stage_ready_i,
  input  logic                         stage_data_valid_i,
  input  logic                 [511:0] stage_data_i,
  output logic                         hold_o,
  output logic                         drain_hold_o,
  output logic                         flush_o,
  output axi_req_t                     axi_req_o,
  input  axi_rsp_t                     axi_rsp_i,
  output logic                         error_event_o,
  output logic                         threshold_event_o
);

  import pd_pkg::*;

  localparam int unsigned DataWidth = Cfg.AxiDataWidth;
  localparam int unsigned BusAddrWidth = Cfg.AxiAddrWidth;
  localparam int unsigned NumLines = Cfg.BufferKiB * 1024 / LineBytes;
  localparam int unsigned LineIndexWidth = $clog2(NumLines);
  localparam int unsigned BeatsPerLine = LineBits / DataWidth;
  localparam int unsigned BeatWidth = (BeatsPerLine > 1) ? $clog2(BeatsPerLine) : 1;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned BurstLines = BurstBeats / BeatsPerLine;
  localparam int unsigned SlotWidth = $clog2(BurstLines);
  localparam int unsigned SlotShift = SlotWidth + 6;
  localparam int unsigned SizeCode = $clog2(DataWidth / 8);
  localparam int unsigned MaxBursts = 32;
  localparam int unsigned OutWidth = $clog2(MaxBursts + 1);
  localparam int unsigned DescWidth = $clog2(MaxBursts);
  localparam int unsigned RingWidth = 24;
  localparam int unsigned HoldMargin = 64;
  // two more lines than the W stage needs, for the registered request and data
  localparam int unsigned LineFifoDepth = 6;

  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic [LineIndexWidth:0] line_count_t;
  typedef logic [RingWidth-1:0] ring_line_t;
  typedef logic [RingWidth:0] ring_count_t;
  typedef logic [4:0] lines_t;
  typedef logic [DescWidth:0] desc_ptr_t;
  typedef logic [OutWidth-1:0] out_count_t;

  typedef struct packed {
    logic [BusAddrWidth-1:0] addr;
    logic [7:0]              len;
  } aw_entry_t;

  typedef struct packed {
    logic                last;
    logic [LineBits-1:0] data;
  } line_entry_t;

  // registers

  logic                           fifo_mode;
  logic       [BusAddrWidth-1:12] ring_base;
  logic       [             17:0] ring_blocks;
  ring_line_t                     read_line;
  logic                           read_lap;
  logic       [             23:0] timeout;
  ring_line_t                     threshold;
  logic       [              8:0] status;
  out_count_t                     outstanding_q;
  ring_line_t                     write_off_q;
  logic                           write_lap_q;
  ring_line_t                     error_off_q;
  logic                           error_lap_q;
  logic       [             31:0] lines_sent_q;
  logic                           hold_q;

  pd_axi_drain_regs u_regs (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ureg_req_i   (ureg_req_i),
    .ureg_rsp_o   (ureg_rsp_o),
    .start_i      (start_i),
    .fifo_mode_o  (fifo_mode),
    .ring_base_o  (ring_base),
    .ring_blocks_o(ring_blocks),
    .read_line_o  (read_line),
    .read_lap_o   (read_lap),
    .timeout_o    (timeout),
    .threshold_o  (threshold),
    .write_line_i (write_off_q),
    .write_lap_i  (write_lap_q),
    .status_i     (status),
    .outstanding_i(6'(outstanding_q)),
    .error_line_i (error_off_q),
    .error_lap_i  (error_lap_q),
    .lines_sent_i (lines_sent_q),
    .hold_i       (hold_q)
  );

  assign fifo_mode_o   = fifo_mode;
  assign ring_blocks_o = ring_blocks;

  // capture session, from a capture start in AXI mode to the next start

  logic                                 active_q;
  logic                                 fifo_q;
  ring_line_t                           ring_lines_q;
  logic       [RingWidth-SlotWidth-1:0] last_slot_q;
  logic       [      BusAddrWidth-1:12] base_q;
  logic                                 error_q;
  logic                                 size_error_q;
  logic       [                    1:0] resp_q;
  logic                                 wrapped_q;
  logic                                 ended;
  logic                                 size_error;
  logic                                 capturing_q;
  line_index_t                          write_line_q;
  logic                                 open_dirty_q;

  // The buffer's pointer and flags are taken into registers first, because
  // the burst choice behind them is long.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capturing_q  <= 1'b0;
      write_line_q <= '0;
      open_dirty_q <= 1'b0;
    end else begin
      capturing_q  <= capturing_i;
      write_line_q <= write_line_i[LineIndexWidth-1:0];
      open_dirty_q <= open_dirty_i;
    end
  end

  assign ended      = active_q && !capturing_q;
  assign size_error = start_i && axi_mode_i && ring_blocks == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      fifo_q       <= 1'b0;
      ring_lines_q <= '0;
      last_slot_q  <= '0;
      base_q       <= '0;
    end else if (start_i) begin
      active_q     <= axi_mode_i;
      fifo_q       <= fifo_mode;
      ring_lines_q <= {ring_blocks, 6'd0};
      last_slot_q  <= {ring_blocks, (6 - SlotWidth)'(0)} - 1'b1;
      base_q       <= ring_base;
    end
  end

  // burst choice

  line_index_t                            stage_line;
  line_index_t                            issue_index_q;
  ring_line_t                             issue_off_q;
  logic                                   issue_lap_q;
  logic        [BusAddrWidth-1:SlotShift] issue_slot_q;
  line_index_t                            avail;
  lines_t                                 slot_left;
  logic                                   full_ready;
  line_count_t                            flush_left_q;
  lines_t                                 short_lines;
  lines_t                                 burst_lines;
  ring_count_t                            free_q;
  lines_t                                 issued_q;
  ring_count_t                            room;
  logic                                   room_ok;
  logic                                   aw_ready_in;
  logic                                   go;
  logic                                   issue_wraps;

  assign stage_line = write_line_q;
  assign avail      = stage_line - issue_index_q;
  assign slot_left  = lines_t'(BurstLines) - lines_t'(issue_off_q[SlotWidth-1:0]);
  assign full_ready = 32'(avail) >= 32'(slot_left);

  // A timeout flush sends short bursts only up to its own last line. Short
  // bursts are taken only below a full slot, so five bits hold them.
  always_comb begin
    short_lines = '0;
    if (ended) begin
      short_lines = lines_t'(avail);
    end else if (flush_left_q != '0) begin
      short_lines = (line_count_t'(avail) < flush_left_q) ? lines_t'(avail) : lines_t'(flush_left_q);
    end
  end

  assign burst_lines = full_ready ? slot_left : lines_t'(short_lines);

  // The free space is registered, so the lines issued in the clock before
  // are taken off it here.
  assign room = free_q - ring_count_t'(issued_q);
  assign room_ok = !fifo_q || ring_count_t'(burst_lines) <= room;
  // the pointers restart in the clock of a capture start, so nothing issues then
  assign go = active_q && !start_i && !error_q && burst_lines != '0 && room_ok &&
      outstanding_q < out_count_t'(MaxBursts) && aw_ready_in;

  // Only a full burst ends its slot, and the ring ends at a slot boundary, so
  // the slot address and the wrap are chosen from registers alone and only
  // the line within the slot adds the burst's length.
  assign issue_wraps = full_ready && issue_off_q[RingWidth-1:SlotWidth] == last_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_index_q <= '0;
      issue_off_q   <= '0;
      issue_lap_q   <= 1'b0;
      issue_slot_q  <= '0;
      issued_q      <= '0;
      free_q        <= '0;
    end else begin
      issued_q <= go ? burst_lines : '0;
      if (issue_lap_q == read_lap) begin
        free_q <= ring_count_t'(ring_lines_q) - ring_count_t'(issue_off_q) +
            ring_count_t'(read_line);
      end else begin
        free_q <= ring_count_t'(read_line) - ring_count_t'(issue_off_q);
      end
      if (start_i) begin
        issue_index_q <= '0;
        issue_off_q   <= '0;
        issue_lap_q   <= 1'b0;
        issue_slot_q  <= {ring_base, (12 - SlotShift)'(0)};
      end else if (go) begin
        issue_index_q <= issue_index_q + line_index_t'(burst_lines);
        if (issue_wraps) begin
          issue_off_q  <= '0;
          issue_lap_q  <= !issue_lap_q;
          issue_slot_q <= {base_q, (12 - SlotShift)'(0)};
        end else if (full_ready) begin
          issue_off_q  <= {issue_off_q[RingWidth-1:SlotWidth] + 1'b1, SlotWidth'(0)};
          issue_slot_q <= issue_slot_q + 1'b1;
        end else begin
          issue_off_q[SlotWidth-1:0] <= issue_off_q[SlotWidth-1:0] + SlotWidth'(burst_lines);
        end
      end
    end
  end

  // idle timeout

  logic [23:0] idle_q;
  logic        unsent;
  logic        expire;
  logic        flush_q;

  assign unsent = active_q && capturing_q && (avail != '0 || open_dirty_q);
  assign expire = unsent && !go && timeout != '0 && flush_left_q == '0 && idle_q == timeout - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q       <= '0;
      flush_left_q <= '0;
      flush_q      <= 1'b0;
    end else begin
      flush_q <= expire && open_dirty_q;
      if (!unsent || go || expire || flush_left_q != '0) begin
        idle_q <= '0;
      end else begin
        idle_q <= idle_q + 1'b1;
      end
      if (start_i) begin
        flush_left_q <= '0;
      end else if (expire) begin
        flush_left_q <= line_count_t'(avail) + line_count_t'(open_dirty_q);
      end else if (go) begin
        flush_left_q <= (line_count_t'(burst_lines) >= flush_left_q) ? '0 :
            flush_left_q - line_count_t'(burst_lines);
      end
    end
  end

  assign flush_o = flush_q;

  // burst records, written at issue and read by the line reads and by B

  lines_t    [MaxBursts-1:0] desc_q;
  desc_ptr_t                 desc_issue_q;
  desc_ptr_t                 desc_read_q;
  desc_ptr_t                 desc_resp_q;

  always_ff @(posedge clk_i) begin
    if (go) begin
      desc_q[desc_issue_q[DescWidth-1:0]] <= burst_lines;
    end
  end

  // AW channel

  aw_entry_t aw_entry;
  aw_entry_t aw_head;
  logic      aw_valid;
  logic      aw_ready;

  assign aw_entry = '{
      addr: {issue_slot_q, issue_off_q[SlotWidth-1:0], 6'd0},
      len: 8'(32'(burst_lines) * BeatsPerLine - 1)
    };
  assign aw_ready = axi_rsp_i.aw_ready;

  pd_fifo #(
    .T    (aw_entry_t),
    .Depth(2)
  ) u_aw_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(go),
    .push_ready_o(aw_ready_in),
    .push_data_i (aw_entry),
    .pop_valid_o (aw_valid),
    .pop_ready_i (aw_ready),
    .pop_data_o  (aw_head),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Line reads, in order, for bursts already issued. A read waits in a
  // request register until the buffer's ready takes it, and its line comes
  // back two or more clocks later. The lines in the request register, in
  // flight and in the line buffer never outnumber the buffer's entries.
  localparam int unsigned FlightWidth = $clog2(LineFifoDepth + 1);

  line_index_t                               read_index_q;
  lines_t                                    read_left_q;
  lines_t                                    read_lines;
  logic                                      read_have;
  logic                                      read_room;
  logic                                      read_load;
  logic                                      stage_valid_q;
  line_index_t                               stage_line_q;
  logic                                      stage_last_q;
  logic                                      stage_move;
  logic        [FlightWidth-1:0]             flight_q;
  logic                                      arrive_last;
  logic        [$clog2(LineFifoDepth+1)-1:0] line_count;

  assign read_have  = read_left_q != '0 || desc_read_q != desc_issue_q;
  assign read_lines = (read_left_q != '0) ? read_left_q : desc_q[desc_read_q[DescWidth-1:0]];
  assign stage_move = stage_valid_q && stage_ready_i;
  assign read_room  = 32'(line_count) + 32'(flight_q) + 32'(stage_valid_q) < LineFifoDepth;
  assign read_load  = read_have && read_room && (!stage_valid_q || stage_move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q  <= '0;
      read_left_q   <= '0;
      desc_read_q   <= '0;
      stage_valid_q <= 1'b0;
      stage_line_q  <= '0;
      stage_last_q  <= 1'b0;
      flight_q      <= '0;
    end else begin
      flight_q <= flight_q + FlightWidth'(stage_move) - FlightWidth'(stage_data_valid_i);
      if (read_load) begin
        stage_valid_q <= 1'b1;
        stage_line_q  <= read_index_q;
        stage_last_q  <= read_lines == lines_t'(1);
        read_left_q   <= read_lines - 1'b1;
        if (read_left_q == '0) begin
          desc_read_q <= desc_read_q + 1'b1;
        end
      end else if (stage_move) begin
        stage_valid_q <= 1'b0;
      end
      // a start during a transfer keeps the burst count, so the W channel stays whole
      if (start_i) begin
        read_index_q <= '0;
      end else if (read_load) begin
        read_index_q <= read_index_q + 1'b1;
      end
    end
  end

  assign stage_valid_o = stage_valid_q;
  assign stage_line_o  = 20'(stage_line_q);

  // the last-line marks of the reads in flight, in order
  pd_fifo #(
    .T    (logic),
    .Depth(LineFifoDepth)
  ) u_last_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(stage_move),
    /* verilator lint_off PINCONNECTEMPTY */
    .push_ready_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .push_data_i (stage_last_q),
    /* verilator lint_off PINCONNECTEMPTY */
    .pop_valid_o (),
    /* verilator lint_on PINCONNECTEMPTY */
    .pop_ready_i (stage_data_valid_i),
    .pop_data_o  (arrive_last),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // W channel

  line_entry_t                 line_head;
  logic                        line_valid;
  logic                        line_pop;
  logic                        w_valid_q;
  logic                        w_last_q;
  logic        [DataWidth-1:0] w_data_q;
  logic        [BeatWidth-1:0] beat_q;
  logic                        w_load;
  logic                        w_ready;
  logic                        line_done;

  assign w_ready   = axi_rsp_i.w_ready;
  assign w_load    = line_valid && (!w_valid_q || w_ready);
  assign line_done = BeatsPerLine == 1 || beat_q == BeatWidth'(BeatsPerLine - 1);
  assign line_pop  = w_load && line_done;

  pd_fifo #(
    .T    (line_entry_t),
    .Depth(LineFifoDepth)
  ) u_line_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(stage_data_valid_i),
    /* verilator lint_off PINCONNECTEMPTY */
    .push_ready_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .push_data_i ('{last: arrive_last, data: stage_data_i}),
    .pop_valid_o (line_valid),
    .pop_ready_i (line_pop),
    .pop_data_o  (line_head),
    .count_o     (line_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      beat_q    <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_last_q  <= line_head.last && line_done;
        beat_q    <= line_done ? '0 : beat_q + 1'b1;
      end else if (w_ready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  logic [DataWidth-1:0] beat_data;

  if (BeatsPerLine > 1) begin : g_beats
    assign beat_data = line_head.data[32'(beat_q)*DataWidth+:DataWidth];
  end else begin : g_one_beat
    assign beat_data = line_head.data;
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q <= beat_data;
    end
  end

  // B channel and the pointer that software sees

  logic b_valid;
  logic b_take;
  logic b_okay;
  lines_t b_lines;
  ring_count_t write_end;
  logic b_ready_q;

  assign b_valid   = axi_rsp_i.b_valid;
  assign b_take    = b_valid && b_ready_q && outstanding_q != '0;
  assign b_okay    = !axi_rsp_i.b.resp[1];
  assign b_lines   = desc_q[desc_resp_q[DescWidth-1:0]];
  assign write_end = ring_count_t'(write_off_q) + ring_count_t'(b_lines);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q     <= 1'b0;
      outstanding_q <= '0;
      desc_issue_q  <= '0;
      desc_resp_q   <= '0;
    end else begin
      b_ready_q <= 1'b1;
      if (go) begin
        desc_issue_q <= desc_issue_q + 1'b1;
      end
      if (b_take) begin
        desc_resp_q <= desc_resp_q + 1'b1;
      end
      outstanding_q <= outstanding_q + out_count_t'(go) - out_count_t'(b_take);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_off_q   <= '0;
      write_lap_q   <= 1'b0;
      lines_sent_q  <= '0;
      error_q       <= 1'b0;
      size_error_q  <= 1'b0;
      resp_q        <= '0;
      error_off_q   <= '0;
      error_lap_q   <= 1'b0;
      wrapped_q     <= 1'b0;
      error_event_o <= 1'b0;
    end else begin
      error_event_o <= size_error || (b_take && !b_okay && !error_q && active_q);
      if (start_i) begin
        write_off_q  <= '0;
        write_lap_q  <= 1'b0;
        lines_sent_q <= '0;
        error_q      <= size_error;
        size_error_q <= size_error;
        resp_q       <= '0;
        error_off_q  <= '0;
        error_lap_q  <= 1'b0;
        wrapped_q    <= 1'b0;
      end else if (b_take && active_q && !error_q) begin
        if (b_okay) begin
          lines_sent_q <= lines_sent_q + 32'(b_lines);
          if (write_end == ring_count_t'(ring_lines_q)) begin
            write_off_q <= '0;
            write_lap_q <= !write_lap_q;
            wrapped_q   <= 1'b1;
          end else begin
            write_off_q <= ring_line_t'(write_end);
          end
        end else begin
          error_q     <= 1'b1;
          resp_q      <= axi_rsp_i.b.resp;
          error_off_q <= write_off_q;
          error_lap_q <= write_lap_q;
        end
      end
    end
  end

  // packer hold, ring threshold and status

  line_index_t occupancy;
  ring_count_t unread;
  logic        waiting;
  logic        busy;

  assign occupancy = stage_line - read_index_q;
  assign unread = (write_lap_q == read_lap) ?
      ring_count_t'(write_off_q) - ring_count_t'(read_line) :
      ring_count_t'(ring_lines_q) - ring_count_t'(read_line) + ring_count_t'(write_off_q);

  logic hold_next;
  logic error_next;
  logic drain_hold_q;

  assign hold_next  = active_q && !start_i && 32'(occupancy) >= NumLines - HoldMargin;
  assign error_next = start_i ? size_error : error_q || (b_take && active_q && !b_okay);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q            <= 1'b0;
      drain_hold_q      <= 1'b0;
      threshold_event_o <= 1'b0;
    end else begin
      hold_q       <= hold_next;
      drain_hold_q <= hold_next && !error_next;
      threshold_event_o <= active_q && threshold != '0 && unread >= ring_count_t'(threshold);
    end
  end

  assign hold_o = hold_q;
  // a hold that sending will end, which a stopped drain's hold is not
  assign drain_hold_o = drain_hold_q;
  assign waiting = active_q && fifo_q && !error_q && burst_lines != '0 && !room_ok;
  assign busy = active_q && (capturing_q || outstanding_q != '0 || (!error_q && avail != '0));
  assign status = {
    hold_q, wrapped_q, waiting, active_q && clamped_i, size_error_q, resp_q, error_q, busy
  };

  // AXI request

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw.id    = '0;
    axi_req_o.aw.addr  = aw_head.addr;
    axi_req_o.aw.len   = aw_head.len;
    axi_req_o.aw.size  = 3'(SizeCode);
    axi_req_o.aw.burst = 2'b01;
    axi_req_o.aw.cache = 4'b0011;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w.data   = w_data_q;
    axi_req_o.w.strb   = '1;
    axi_req_o.w.last   = w_last_q;
    axi_req_o.w_valid  = w_valid_q;
    axi_req_o.b_ready  = b_ready_q;
  end

  // the drain writes only: no read channel, and only resp of B is used
  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i, write_line_i[19:LineIndexWidth]};

`ifndef SYNTHESIS
  initial begin
    assert (DataWidth inside {128, 256, 512});
    assert ($bits(axi_req_o.w.data) == DataWidth)
    else
      $fatal(
        1, "pd_axi_drain: W data of %0d bits in a build of %0d", $bits(axi_req_o.w.data), DataWidth
      );
    assert ($bits(axi_req_o.aw.addr) == BusAddrWidth);
    assert (NumLines > 2 * HoldMargin);
  end

  // handshakes
  ap_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
    axi_req_o.aw
  ))
  else $error("pd_axi_drain: AW dropped or changed before AWREADY");

  ap_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
    axi_req_o.w
  ))
  else $error("pd_axi_drain: W dropped or changed before WREADY");

  ap_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.b_valid && axi_req_o.b_ready |-> outstanding_q != '0)
  else $error("pd_axi_drain: B response with no burst outstanding");

  ap_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !axi_req_o.ar_valid)
  else $error("pd_axi_drain: read address raised");

  // burst shape
  ap_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> axi_req_o.aw.burst == 2'b01 && axi_req_o.aw.size == 3'(SizeCode) &&
      axi_req_o.aw.len < 8'(BurstBeats) && (32'(axi_req_o.aw.len) + 1) % BeatsPerLine == 0 &&
      axi_req_o.aw.addr[5:0] == '0)
  else $error("pd_axi_drain: burst of length %0d at %h", axi_req_o.aw.len, axi_req_o.aw.addr);

  ap_aw_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> 32'(axi_req_o.aw.addr[11:0] & 12'(BurstBeats * DataWidth / 8 - 1)) +
      (32'(axi_req_o.aw.len) + 1) * (DataWidth / 8) <= BurstBeats * DataWidth / 8)
  else $error("pd_axi_drain: burst at %h leaves its slot", axi_req_o.aw.addr);

  ap_aw_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> 32'(axi_req_o.aw.addr[11:0]) + (32'(axi_req_o.aw.len) + 1) * (DataWidth / 8) <= 4096)
  else $error("pd_axi_drain: burst at %h crosses 4 KiB", axi_req_o.aw.addr);

  // outstanding bursts, at the bus and inside
  int unsigned bus_outstanding;
  int unsigned beats_owed;
  int unsigned burst_beats[$];
  int unsigned w_beat_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_outstanding <= 0;
      beats_owed      <= 0;
      w_beat_count    <= 0;
      burst_beats.delete();
    end else begin
      bus_outstanding <= bus_outstanding + 32'(axi_req_o.aw_valid && axi_rsp_i.aw_ready) -
          32'(axi_rsp_i.b_valid && axi_req_o.b_ready && bus_outstanding != 0);
      if (go) begin
        burst_beats.push_back(32'(burst_lines) * BeatsPerLine);
      end
      beats_owed <= beats_owed + (go ? 32'(burst_lines) * BeatsPerLine : 0) -
          32'(axi_req_o.w_valid && axi_rsp_i.w_ready);
      if (axi_req_o.w_valid && axi_rsp_i.w_ready) begin
        if (axi_req_o.w.last) begin
          w_beat_count <= 0;
          if (burst_beats.size() == 0 || burst_beats[0] != w_beat_count + 1) begin
            $error("pd_axi_drain: WLAST after %0d beats", w_beat_count + 1);
          end
          if (burst_beats.size() != 0) begin
            void'(burst_beats.pop_front());
          end
        end else begin
          w_beat_count <= w_beat_count + 1;
          if (burst_beats.size() != 0 && w_beat_count + 1 >= burst_beats[0]) begin
            $error("pd_axi_drain: no WLAST on beat %0d", w_beat_count + 1);
          end
        end
      end
    end
  end

  ap_bus_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_outstanding <= MaxBursts)
  else $error("pd_axi_drain: %0d bursts outstanding", bus_outstanding);

  ap_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= out_count_t'(MaxBursts))
  else $error("pd_axi_drain: burst count %0d", outstanding_q);

  ap_w_after_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && axi_rsp_i.w_ready |-> beats_owed != 0)
  else $error("pd_axi_drain: W beat beyond the bursts issued");

  // line reads and the staging SRAM
  ap_line_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_data_valid_i |-> 32'(line_count) < LineFifoDepth)
  else $error("pd_axi_drain: line buffer overflow");

  ap_line_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_data_valid_i |-> flight_q != '0)
  else $error("pd_axi_drain: staged line with no read in flight");

  ap_stage_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_o && !stage_ready_i |=> stage_valid_o && $stable(stage_line_o))
  else $error("pd_axi_drain: line read dropped or changed before the buffer took it");

  ap_read_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && read_load |-> issue_index_q != read_index_q)
  else $error("pd_axi_drain: line %0d read before its burst was issued", read_index_q);

  ap_stage_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && capturing_q |-> 32'(occupancy) < NumLines - HoldMargin / 2)
  else $error("pd_axi_drain: %0d lines staged", occupancy);

  ap_issue_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go |-> 32'(burst_lines) <= 32'(avail))
  else $error("pd_axi_drain: burst of %0d lines with %0d staged", burst_lines, avail);

  ap_desc_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_ptr_t'(desc_issue_q - desc_resp_q) <= desc_ptr_t'(MaxBursts))
  else $error("pd_axi_drain: burst records overrun");
`endif

endmodule
