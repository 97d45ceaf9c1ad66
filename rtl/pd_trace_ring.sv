module pd_trace_ring #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic        clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic        capture_i,
  input  logic        trigger_mode_i,
  input  logic        axi_mode_i,
  input  logic        fifo_mode_i,
  input  logic [17:0] ring_blocks_i,
  input  logic [23:0] pretrig_depth_i,
  input  logic [ 1:0] closed_i,
  input  logic        open_valid_i,
  input  logic [19:0] fill_line_i,
  input  logic [31:0] block_seq_i,
  input  logic        block_start_i,
  input  logic [31:0] block_count_i,
  input  logic        block_end_i,
  input  logic        trigger_i,
  input  logic [31:0] trigger_count_i,
  input  logic [ 5:0] trigger_pos_i,
  input  logic [31:0] records_i,
  input  logic        drain_hold_i,
  input  logic        hold_i,
  input  logic        stop_passed_i,
  output logic        start_o,
  output logic        capturing_o,
  output logic        intake_o,
  output logic        ending_o,
  output logic        write_enable_o,
  output logic        trigger_settled_o,
  output logic [31:0] limit_block_o,
  output logic        triggered_o,
  output logic        done_o,
  output logic        wrapped_o,
  output logic        frozen_o,
  output logic        open_dirty_o,
  output logic        clamped_o,
  output logic [19:0] write_line_o,
  output logic [19:0] oldest_line_o,
  output logic [19:0] trig_line_o,
  output logic [31:0] trig_count_o,
  output logic [31:0] records_kept_o,
  output logic [31:0] block_seq_o,
  output logic        trigger_event_o,
  output logic        done_event_o
);

  import pd_pkg::*;

  localparam int unsigned NumLines = Cfg.BufferKiB * 1024 / LineBytes;
  localparam int unsigned LineIndexWidth = $clog2(NumLines);
  localparam int unsigned NumBlocks = NumLines / LinesPerBlock;
  localparam int unsigned BlockIndexWidth = $clog2(NumBlocks);
  localparam int unsigned LinePosWidth = $clog2(LinesPerBlock);
  localparam int unsigned EndingBlocks = ending_blocks(Cfg.NumSubch, Cfg.TraceFifoDepth, Cfg.SideFifoDepth);

  // Record counts are compared only as differences, which stay below the
  // pre-trigger depth plus the records a full buffer can hold (2^24 + 2^20),
  // so the block table keeps 26 bits.
  localparam int unsigned CountWidth = 26;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [31:0] seq_t;

  initial begin
    if (Cfg.BufferKiB < 64 || Cfg.BufferKiB > 1024 || (Cfg.BufferKiB & (Cfg.BufferKiB - 1)) != 0) begin
      $fatal(1, "pd_trace_ring: BufferKiB %0d is not a power of two from 64 to 1024",
             Cfg.BufferKiB);
    end
  end

  // capture control

  logic capture_q;
  logic capturing_q;
  logic trigger_mode_q;
  logic fifo_q;
  logic [23:0] depth_q;
  logic start;
  logic software_stop;
  logic drain_end;
  logic full_stop;
  logic freeze;
  logic write_enable;
  logic commit_start;
  logic table_write;
  logic commit_trigger;
  logic armed_q;
  seq_t stop_block_q;
  logic last_block_q;
  logic next_is_stop_q;
  logic draining_q;
  logic [$clog2(StopDrainClocks)-1:0] drain_left_q;

  // The next block is always the one after the newest, so both ends of
  // capture are compared a clock ahead and the write enable stays shallow.
  assign start          = capture_i && !capture_q && !capturing_q;
  assign software_stop  = capturing_q && !capture_i && !draining_q;
  assign drain_end      = draining_q && drain_left_q == '0 && !drain_hold_i &&
      (stop_passed_i || hold_i);
  assign full_stop      = capturing_q && !trigger_mode_q && !fifo_q && block_end_i && last_block_q;
  assign freeze         = capturing_q && armed_q && block_start_i && next_is_stop_q;
  assign write_enable   = capturing_q && !freeze;
  assign commit_start   = write_enable && block_start_i;
  assign table_write    = capturing_q && block_start_i;
  assign commit_trigger = write_enable && trigger_i && !triggered_o;

  logic done_q;
  logic frozen_q;
  logic done_event_q;
  logic ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q      <= 1'b0;
      capturing_q    <= 1'b0;
      trigger_mode_q <= 1'b0;
      fifo_q         <= 1'b0;
      depth_q        <= '0;
      done_q         <= 1'b0;
      frozen_q       <= 1'b0;
      done_event_q   <= 1'b0;
      ended_q        <= 1'b0;
    end else begin
      capture_q    <= capture_i;
      done_event_q <= full_stop || freeze;
      ended_q      <= drain_end || full_stop || freeze;
      if (start) begin
        capturing_q    <= 1'b1;
        trigger_mode_q <= trigger_mode_i && !(axi_mode_i && fifo_mode_i);
        fifo_q         <= axi_mode_i && fifo_mode_i;
        depth_q        <= pretrig_depth_i;
        done_q         <= 1'b0;
        frozen_q       <= 1'b0;
      end else if (drain_end || full_stop || freeze) begin
        capturing_q <= 1'b0;
        done_q      <= 1'b1;
        frozen_q    <= freeze;
      end
    end
  end

  // A software stop lets the trace path drain for at least a fixed time, and
  // capture ends once the packer reports every record stamped before the
  // stop packed. The time restarts in every clock in which the AXI drain
  // holds the packer, because records stuck behind the hold would otherwise
  // be dropped. The drain's hold input stays low once the drain has stopped
  // on an error, since that hold never ends, and the packer's hold then
  // ends capture without the packer's report.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q   <= 1'b0;
      drain_left_q <= '0;
    end else if (start || drain_end || full_stop || freeze) begin
      draining_q   <= 1'b0;
      drain_left_q <= '0;
    end else if (software_stop || (draining_q && drain_hold_i)) begin
      draining_q   <= 1'b1;
      drain_left_q <= '1;
    end else if (draining_q && drain_left_q != '0) begin
      drain_left_q <= drain_left_q - 1'b1;
    end
  end

  // Blocks of the ring that capture fills, and blocks within reach of the
  // table. In AXI mode the ring is in memory, and the table still covers only
  // the on-chip buffer's blocks. A zero ring size stops the drain, so the
  // ring then keeps the on-chip length.
  seq_t end_blocks_q;
  seq_t end_last_q;
  seq_t reach_last_q;
  seq_t reach_blocks_q;
  logic memory_ring;
  logic memory_short;
  seq_t start_limit;

  assign memory_ring  = axi_mode_i && ring_blocks_i != '0;
  assign memory_short = memory_ring && 32'(ring_blocks_i) < NumBlocks;

  // the first block that capture may not open, zero while none is known
  assign start_limit = (trigger_mode_i || (axi_mode_i && fifo_mode_i)) ? '0 :
      memory_ring ? seq_t'(ring_blocks_i) : seq_t'(NumBlocks);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_blocks_q   <= seq_t'(NumBlocks);
      end_last_q     <= seq_t'(NumBlocks - 1);
      reach_blocks_q <= seq_t'(NumBlocks);
      reach_last_q   <= seq_t'(NumBlocks - 1);
    end else if (start) begin
      end_blocks_q   <= memory_ring ? seq_t'(ring_blocks_i) : seq_t'(NumBlocks);
      end_last_q     <= memory_ring ? seq_t'(ring_blocks_i) - 1'b1 : seq_t'(NumBlocks - 1);
      reach_blocks_q <= memory_short ? seq_t'(ring_blocks_i) : seq_t'(NumBlocks);
      reach_last_q   <= memory_short ? seq_t'(ring_blocks_i) - 1'b1 : seq_t'(NumBlocks - 1);
    end
  end

  // blocks written in this capture

  logic started_q;
  seq_t newest_q;
  seq_t oldest_q;
  logic wrapped_q;
  count_t [NumBlocks-1:0] start_count_q;
  logic block_wraps;

  assign block_wraps = block_seq_i >= reach_blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_block_q   <= 1'b0;
      next_is_stop_q <= 1'b0;
    end else begin
      last_block_q   <= started_q && newest_q == end_last_q;
      next_is_stop_q <= started_q && newest_q + 1'b1 == stop_block_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      newest_q  <= '0;
      oldest_q  <= '0;
      wrapped_q <= 1'b0;
    end else if (start) begin
      started_q <= 1'b0;
      newest_q  <= '0;
      oldest_q  <= '0;
      wrapped_q <= 1'b0;
    end else if (commit_start) begin
      started_q <= 1'b1;
      newest_q  <= block_seq_i;
      if (block_wraps) begin
        oldest_q  <= block_seq_i - reach_last_q;
        wrapped_q <= 1'b1;
      end
    end
  end

  // The table is read only for blocks started in this capture, so it needs
  // no reset. The entry of a block dropped by a freeze is never read.
  for (genvar block = 0; block < NumBlocks; block++) begin : g_table
    always_ff @(posedge clk_i) begin
      if (table_write && block_seq_i[BlockIndexWidth-1:0] == BlockIndexWidth'(block)) begin
        start_count_q[block] <= block_count_i[CountWidth-1:0];
      end
    end
  end

  // trigger

  logic triggered_q;
  logic [31:0] trig_count_q;
  logic [LineIndexWidth-1:0] trig_line_q;
  count_t protect_target_q;
  logic settling_q;
  logic settled_q;
  logic trigger_event_q;
  count_t trigger_target;
  count_t records_target_q;

  assign trigger_target = trigger_count_i[CountWidth-1:0] - CountWidth'(depth_q);

  // pre-trigger pointer, stepped in rounds of three clocks (read, compare, step)
  typedef enum logic [1:0] {
    RoundRead,
    RoundCompare,
    RoundStep
  } round_e;

  round_e round_q;
  seq_t   protect_q;
  seq_t   protect_next;
  count_t next_count_q;
  logic   next_ok_q;
  count_t target_q;
  logic   final_round_q;
  logic   advance_q;
  logic   behind_q;
  seq_t   oldest_seen_q;
  logic   round_clean;
  count_t protect_count_q;
  logic   short_q;
  logic   clamped_q;
  seq_t   limit_block_q;

  assign protect_next = protect_q + 1'b1;
  assign round_clean  = !advance_q && !behind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      triggered_q      <= 1'b0;
      trig_count_q     <= '0;
      trig_line_q      <= '0;
      protect_target_q <= '0;
      settling_q       <= 1'b0;
      settled_q        <= 1'b0;
      armed_q          <= 1'b0;
      stop_block_q     <= '0;
      trigger_event_q  <= 1'b0;
      records_target_q <= '0;
      round_q          <= RoundRead;
      protect_q        <= '0;
      next_count_q     <= '0;
      next_ok_q        <= 1'b0;
      target_q         <= '0;
      final_round_q    <= 1'b0;
      advance_q        <= 1'b0;
      behind_q         <= 1'b0;
      oldest_seen_q    <= '0;
      protect_count_q  <= '0;
      short_q          <= 1'b0;
      clamped_q        <= 1'b0;
      limit_block_q    <= '0;
    end else if (start) begin
      triggered_q      <= 1'b0;
      trig_count_q     <= '0;
      trig_line_q      <= '0;
      protect_target_q <= '0;
      settling_q       <= 1'b0;
      settled_q        <= 1'b0;
      armed_q          <= 1'b0;
      stop_block_q     <= '0;
      trigger_event_q  <= 1'b0;
      round_q          <= RoundRead;
      protect_q        <= '0;
      next_ok_q        <= 1'b0;
      final_round_q    <= 1'b0;
      advance_q        <= 1'b0;
      behind_q         <= 1'b0;
      short_q          <= 1'b0;
      clamped_q        <= 1'b0;
      limit_block_q    <= start_limit;
    end else begin
      trigger_event_q  <= commit_trigger;
      // A clock late, so it never counts records packed behind the trigger
      // in the clock that commits it.
      records_target_q <= records_i[CountWidth-1:0] - CountWidth'(depth_q);
      if (commit_trigger) begin
        triggered_q      <= 1'b1;
        trig_count_q     <= trigger_count_i;
        trig_line_q      <= {block_seq_i[BlockIndexWidth-1:0], trigger_pos_i};
        protect_target_q <= trigger_target;
        settling_q       <= trigger_mode_q;
        settled_q        <= !trigger_mode_q;
      end

      case (round_q)
        RoundRead: begin
          round_q         <= RoundCompare;
          next_count_q    <= start_count_q[protect_next[BlockIndexWidth-1:0]];
          protect_count_q <= start_count_q[protect_q[BlockIndexWidth-1:0]];
          next_ok_q       <= started_q && $signed(newest_q - protect_next) >= 0;
          target_q        <= triggered_q ? protect_target_q : records_target_q;
          final_round_q   <= settling_q;
        end
        RoundCompare: begin
          round_q       <= RoundStep;
          advance_q     <= next_ok_q && $signed(target_q - next_count_q) >= 0;
          behind_q      <= $signed(protect_q - oldest_q) < 0;
          oldest_seen_q <= oldest_q;
          // the kept block starts after the target only when older blocks were dropped
          short_q       <= wrapped_q && $signed(target_q - protect_count_q) < 0;
        end
        default: begin
          round_q <= RoundRead;
          if (behind_q) begin
            protect_q <= oldest_seen_q;
          end else if (advance_q) begin
            protect_q <= protect_next;
          end
          if (final_round_q && round_clean) begin
            settling_q   <= 1'b0;
            settled_q    <= 1'b1;
            armed_q      <= 1'b1;
            stop_block_q <= protect_q + end_blocks_q;
            clamped_q    <= short_q;
            // published with settled, which the packer reads a clock later
            limit_block_q <= protect_q + end_blocks_q;
          end
        end
      endcase
    end
  end

  // Capture is ending once the block being filled is one of the last
  // EndingBlocks blocks that the ring can take, which leaves room for every
  // record that can still come ahead of a refresh run's record. Before the freeze block is
  // settled, the pre-trigger pointer gives the earliest freeze block that a
  // trigger could set, because the pointer only moves forward.
  seq_t stop_ahead_q;
  logic ending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_ahead_q <= '0;
      ending_q     <= 1'b0;
    end else begin
      stop_ahead_q <= armed_q ? stop_block_q : protect_q + end_blocks_q;
      if (!capturing_q || start) begin
        ending_q <= 1'b0;
      end else if (software_stop || draining_q) begin
        ending_q <= 1'b1;
      end else if (fifo_q || !started_q) begin
        ending_q <= 1'b0;
      end else if (trigger_mode_q) begin
        ending_q <= $signed(stop_ahead_q - newest_q) <= $signed(EndingBlocks);
      end else begin
        ending_q <= $signed(end_last_q - newest_q) < $signed(EndingBlocks);
      end
    end
  end

  // write pointer, and the line that WRITE_LINE shows, which steps past the
  // open line once capture has ended

  logic [LineIndexWidth-1:0] fill_line_q;
  logic [LineIndexWidth-1:0] fill_line_next;
  logic [LineIndexWidth-1:0] write_line_q;
  logic open_dirty_q;
  logic open_dirty_next;
  logic capturing_next;

  always_comb begin
    fill_line_next  = fill_line_q;
    open_dirty_next = open_dirty_q;
    if (start) begin
      fill_line_next  = '0;
      open_dirty_next = 1'b0;
    end else if (write_enable) begin
      if (closed_i != 2'd0) begin
        fill_line_next  = fill_line_i[LineIndexWidth-1:0];
        open_dirty_next = open_valid_i;
      end else if (open_valid_i) begin
        open_dirty_next = 1'b1;
      end
    end
  end

  assign capturing_next = start || (capturing_q && !(drain_end || full_stop || freeze));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_line_q  <= '0;
      open_dirty_q <= 1'b0;
      write_line_q <= '0;
    end else begin
      fill_line_q  <= fill_line_next;
      open_dirty_q <= open_dirty_next;
      write_line_q <= fill_line_next + LineIndexWidth'(!capturing_next && open_dirty_next);
    end
  end

  // Output of the packer that the buffer keeps. The count that RECORDS shows
  // follows the kept outputs only, so the chunk that a freeze drops or that
  // comes after the end is never counted. It restarts in the clock after
  // capturing rises, with the packer's own count.
  logic discard;
  logic capturing_prev_q;
  logic [31:0] records_kept_q;
  seq_t block_seq_q;

  // The packer's output in the clock after capture ends was made while it
  // still ran, and is dropped like the output of the freeze clock.
  assign discard = freeze || ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capturing_prev_q <= 1'b0;
      records_kept_q   <= '0;
      block_seq_q      <= '0;
    end else begin
      capturing_prev_q <= capturing_q;
      if (capturing_q && !capturing_prev_q) begin
        records_kept_q <= '0;
        block_seq_q    <= '0;
      end else if (!discard && capturing_q) begin
        records_kept_q <= records_i;
        block_seq_q    <= block_seq_i;
      end
    end
  end

  // Registered copies of the control flags that other units read. Intake
  // rises with capturing but falls a clock after the clear, because the
  // clear is seen only in its own clock.
  logic start_q;
  logic intake_q;
  logic draining_next;

  assign draining_next = !(start || drain_end || full_stop || freeze) &&
      (software_stop || draining_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q  <= 1'b0;
      intake_q <= 1'b0;
    end else begin
      start_q  <= start;
      intake_q <= capturing_next && capture_i && !draining_next;
    end
  end

  // counts above the compared width are not needed
  logic unused_counts;
  assign unused_counts     = ^{block_count_i[31:CountWidth], fill_line_i[19:LineIndexWidth]};

  // outputs

  assign capturing_o       = capturing_q;
  assign intake_o          = intake_q;
  assign ending_o          = ending_q;
  assign write_enable_o    = write_enable;
  assign trigger_settled_o = settled_q;
  assign limit_block_o     = limit_block_q;
  assign triggered_o       = triggered_q;
  assign done_o            = done_q;
  assign wrapped_o         = wrapped_q;
  assign frozen_o          = frozen_q;
  assign start_o           = start_q;
  assign open_dirty_o      = open_dirty_q;
  assign clamped_o         = clamped_q;
  assign write_line_o      = 20'(write_line_q);
  assign oldest_line_o     = 20'({oldest_q[BlockIndexWidth-1:0], LinePosWidth'(0)});
  assign trig_line_o       = 20'(trig_line_q);
  assign trig_count_o      = trig_count_q;
  assign trigger_event_o   = trigger_event_q;
  assign done_event_o      = done_event_q;
  assign records_kept_o    = records_kept_q;
  assign block_seq_o       = block_seq_q;

`ifndef SYNTHESIS
  ap_blocks_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_start && started_q |-> block_seq_i == newest_q + 1'b1)
  else $error("pd_trace_ring: block %0d started after block %0d", block_seq_i, newest_q);

  // in a clock that also starts a block, the block that ends is the one before
  ap_full_stop_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capturing_q && block_end_i |-> last_block_q == (block_seq_i - 32'(block_start_i) == end_last_q))
  else $error("pd_trace_ring: last block of the buffer misjudged at block %0d", block_seq_i);

  // a clock that ends one block and starts the next is never dropped whole
  ap_block_end_and_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capturing_q && block_end_i && block_start_i |-> !freeze && !full_stop &&
      block_seq_i != limit_block_q)
  else $error("pd_trace_ring: block %0d started behind a block end at the limit", block_seq_i);

  ap_freeze_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capturing_q && armed_q && block_start_i |-> next_is_stop_q == (block_seq_i == stop_block_q))
  else $error("pd_trace_ring: freeze block misjudged at block %0d", block_seq_i);

  ap_first_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_start && !started_q |-> block_seq_i == '0)
  else $error("pd_trace_ring: capture started at block %0d", block_seq_i);

  ap_writes_in_current_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_enable && (closed_i != 2'd0 || open_valid_i) && !block_start_i |-> started_q &&
      block_seq_i == newest_q)
  else $error("pd_trace_ring: lines of block %0d outside the current block", block_seq_i);

  ap_oldest_before_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
    newest_q - oldest_q
  ) >= 0 && $signed(
    newest_q - oldest_q
  ) < NumBlocks)
  else $error("pd_trace_ring: oldest block %0d, newest %0d", oldest_q, newest_q);

  ap_protect_not_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_q || $signed(
    newest_q - protect_q
  ) >= 0)
  else $error("pd_trace_ring: pre-trigger pointer %0d ahead of block %0d", protect_q, newest_q);

  ap_stop_block_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q && capturing_q |-> $signed(
    stop_block_q - newest_q
  ) >= 1)
  else $error("pd_trace_ring: freeze block %0d not ahead of block %0d", stop_block_q, newest_q);

  ap_no_block_while_settling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settling_q |-> !commit_start)
  else $error("pd_trace_ring: block started while the trigger settles");

  ap_settle_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
    settling_q
  ) |-> ##[1:15] !settling_q)
  else $error("pd_trace_ring: trigger not settled within 15 clocks");

  ap_full_stop_first_lap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capturing_q && !trigger_mode_q && !fifo_q |-> block_seq_i < end_blocks_q || !block_start_i)
  else $error("pd_trace_ring: stop mode wrote past the end of the buffer");
`endif

endmodule
