module pd_packer #(
  parameter  pd_pkg::pd_cfg_t Cfg           = pd_pkg::PdDefaultCfg,
  localparam int unsigned     MergeOut      = pd_pkg::merge_out(Cfg.NumSubch),
  localparam int unsigned     LinesPerClock = pd_pkg::lines_per_clock(Cfg.NumSubch),
  localparam int unsigned     NumWrites     = LinesPerClock + 1,
  localparam int unsigned     NumLines      = Cfg.BufferKiB * 1024 / pd_pkg::LineBytes,
  localparam int unsigned     LineIndexWidth = $clog2(NumLines),
  localparam int unsigned     BankAddrWidth = $clog2(NumLines / pd_pkg::BufferBanks)
) (
  input  logic                                         clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                         rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  pd_pkg::pd_rec_t  [          MergeOut-1:0] in_recs_i,
  input  logic                                         in_valid_i,
  output logic                                         in_ready_o,
  input  logic                                         capturing_i,
  input  logic                                         intake_i,
  input  pd_pkg::pd_itime_t                            now_i,
  input  pd_pkg::pd_itime_t                            in_bound_i,
  input  logic                                         codec_i,
  input  logic                                         trigger_settled_i,
  input  logic             [                     31:0] limit_block_i,
  input  logic                                         hold_i,
  input  logic                                         flush_i,
  output pd_pkg::pd_line_t [     LinesPerClock-1:0] lines_o,
  output pd_pkg::pd_line_t                             open_line_o,
  output logic [pd_pkg::BufferBanks-1:0]                bank_write_o,
  output logic [pd_pkg::BufferBanks-1:0][NumWrites-1:0] bank_select_o,
  output logic [pd_pkg::BufferBanks-1:0][BankAddrWidth-1:0] bank_addr_o,
  output logic [LineIndexWidth-1:0]                     fill_line_o,
  output logic             [                     31:0] records_o,
  output logic             [                     31:0] block_seq_o,
  output logic             [                      5:0] line_pos_o,
  output logic                                         block_start_o,
  output logic             [                     31:0] block_count_o,
  output logic                                         block_end_o,
  output logic                                         trigger_o,
  output logic             [                     31:0] trigger_count_o,
  output logic             [                      5:0] trigger_pos_o,
  output logic                                         stop_passed_o
);

  import pd_pkg::*;

  localparam int unsigned NumRecs = MergeOut;
  localparam int unsigned RecBits = MaxRecBytes * 8;
  localparam int unsigned ChunkBytes = LinesPerClock * LineBytes;
  localparam int unsigned ChunkBits = ChunkBytes * 8;
  localparam int unsigned WindowBits = ChunkBits + LineBits;
  localparam int unsigned WindowBytes = ChunkBytes + LineBytes;
  localparam int unsigned SyncBytes = 24;
  localparam int unsigned CtxBytes = Cfg.HasCodec ? CodecCtxBytes * Cfg.NumSubch : 0;
  localparam int unsigned CtxBits = CodecCtxBytes * 8;
  localparam int unsigned SyncBits = (SyncBytes + CtxBytes) * 8;
  localparam int unsigned OffsetWidth = $clog2(NumRecs * MaxRecBytes + ChunkBytes + 1);
  localparam int unsigned LimitWidth = $clog2(BlockBytes + NumRecs * MaxRecBytes + 1);
  localparam int unsigned RoomWidth = LimitWidth + 1;
  localparam int unsigned PlaceWidth = $clog2(ChunkBytes);
  localparam int unsigned BytesWidth = $clog2(ChunkBytes + 1);
  localparam int unsigned FillWidth = $clog2(LineBytes);
  localparam int unsigned TotalWidth = $clog2(ChunkBytes + LineBytes);
  localparam int unsigned ClosedWidth = TotalWidth - FillWidth;
  localparam int unsigned LinePosWidth = $clog2(LinesPerBlock);
  localparam int unsigned BankWidth = $clog2(BufferBanks);
  localparam int unsigned IndexWidth = $clog2(NumRecs + 1);
  localparam int unsigned LenWidth = 6;
  localparam pd_ts_t TsMask = (Cfg.TsWidth >= TsMaxWidth) ? '1 : ((pd_ts_t'(1) << Cfg.TsWidth) - 1);

  // Where a sync record and a record of the largest size do not fit behind a
  // block end at the open line's end in every chunk, a clock that starts a
  // block may fill the window (the open line and the chunk's lines) up to its
  // last byte, which closes no more lines than a chunk does.
  localparam bit WindowSync = LineBytes + SyncBytes + CtxBytes + MaxRecBytes > ChunkBytes;
  localparam int unsigned SyncRoomBytes = WindowSync ? WindowBytes - 1 : ChunkBytes;

  // room for records in a chunk, and in a block behind its sync record
  localparam logic [OffsetWidth-1:0] ChunkRoom = OffsetWidth'(ChunkBytes);
  localparam logic [OffsetWidth-1:0] SyncChunkRoom = OffsetWidth'(SyncRoomBytes - SyncBytes);
  localparam logic [LimitWidth-1:0] BlockRoom = LimitWidth'(BlockBytes - SyncBytes);

  localparam logic [7:0] SyncFlags = {3'b000, Cfg.TsWidth > RawTsWidth, 3'(Cfg.NumSubch - 1), 1'b0};

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [LimitWidth-1:0] limit_t;
  typedef logic [RoomWidth-1:0] room_t;
  typedef logic [PlaceWidth-1:0] place_t;
  typedef logic [NumRecs-1:0] mask_t;
  typedef logic [CtxBits-1:0] ctx_t;

  // the codec context lengthens the sync record while the codec is on
  offset_t sync_bytes;
  offset_t sync_chunk_room;
  limit_t  block_room;

  assign sync_bytes      = offset_t'(SyncBytes) + (codec_i ? offset_t'(CtxBytes) : '0);
  assign sync_chunk_room = offset_t'(SyncRoomBytes) - sync_bytes;
  assign block_room      = limit_t'(BlockBytes) - limit_t'(sync_bytes);

  typedef struct packed {
    logic                trigger;
    logic [LenWidth-1:0] len;
    pd_ts_t              ts;
    logic [RecBits-1:0]  data;
  } slot_t;

  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= trigger_settled_i;
    end
  end

  // input
  //
  // The ready is a register that is high only while the loop holds no
  // records, so a bundle that arrives goes straight into the loop in its own
  // clock, and whatever of it is left over is kept in the loop's registers.
  // The end offsets are summed from the merger's registered lengths.
  logic                ready_q;
  logic                bundle_load;
  mask_t               in_mask;
  slot_t [NumRecs-1:0] in_slots;

  assign in_ready_o  = ready_q;
  assign bundle_load = in_valid_i && ready_q && capturing_i;

  always_comb begin
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      in_mask[rec]          = in_recs_i[rec].valid && bundle_load;
      in_slots[rec].trigger = in_recs_i[rec].cls == CLS_TRIGGER && in_recs_i[rec].data[15:8] != 8'd2;
      in_slots[rec].len     = in_recs_i[rec].len;
      in_slots[rec].ts      = in_recs_i[rec].ts & TsMask;
      in_slots[rec].data    = in_recs_i[rec].data;
    end
  end

  // bundle offsets

  logic [NumRecs-1:0][LenWidth-1:0] in_len;
  offset_t [NumRecs-1:0] in_end;
  logic [NumRecs-1:0][RecBits-1:0] in_data;
  mask_t in_trigger;
  mask_t in_first_trigger;
  logic [IndexWidth-1:0] in_count;

  always_comb begin
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      in_len[rec]     = in_recs_i[rec].valid ? in_slots[rec].len : '0;
      in_trigger[rec] = in_mask[rec] && in_slots[rec].trigger;
      for (int unsigned byte_index = 0; byte_index < MaxRecBytes; byte_index++) begin
        in_data[rec][byte_index*8+:8] = (byte_index < in_slots[rec].len) ?
            in_slots[rec].data[byte_index*8+:8] : 8'h00;
      end
    end
  end

  // end offsets, written as plain sums so that synthesis builds one
  // carry-save tree for each
  always_comb begin
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      in_end[rec] = '0;
      for (int unsigned prior = 0; prior <= rec; prior++) begin
        in_end[rec] += offset_t'(in_len[prior]);
      end
    end
  end

  // bytes of every run of records, for the records behind a block end
  offset_t [NumRecs-1:0][NumRecs-1:0] in_run;

  always_comb begin
    in_run = '0;
    for (int unsigned first = 0; first < NumRecs; first++) begin
      for (int unsigned rec = first; rec < NumRecs; rec++) begin
        for (int unsigned member = first; member <= rec; member++) begin
          in_run[first][rec] += offset_t'(in_len[member]);
        end
      end
    end
  end

  always_comb begin
    in_first_trigger = in_trigger & ~(in_trigger - 1'b1);
    in_count = '0;
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      in_count += IndexWidth'(in_mask[rec]);
    end
  end

  // Capture start and stop by internal time. The start is the time of the
  // clock before the last one with capture off, which is the access clock
  // of the write that set CTRL.capture. The stop is the time of the last
  // clock of intake, the first clock not taken after a software stop.
  pd_itime_t now_q;
  pd_itime_t start_itime_q;
  pd_itime_t stop_itime_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q         <= '0;
      start_itime_q <= '0;
      stop_itime_q  <= '0;
    end else begin
      now_q <= now_i;
      if (!capturing_i) begin
        start_itime_q <= now_q;
      end
      if (intake_i) begin
        stop_itime_q <= now_i;
      end
    end
  end

  // Records stamped before the start can still leave the merger after it.
  // They lead their bundle, because the merger writes in time order. A
  // bundle that holds any is not packed in its arrival clock. The loop keeps
  // its other records as if the old ones had been taken, so that they start
  // from the old ones' end, and a bundle of old records only is dropped.
  mask_t in_old;
  mask_t in_old_last;
  mask_t in_new_trigger;
  logic skip;
  logic skip_all;
  offset_t old_end;
  logic [IndexWidth-1:0] old_count;

  always_comb begin
    old_end   = '0;
    old_count = '0;
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      in_old[rec] = in_mask[rec] && in_recs_i[rec].itime < start_itime_q;
    end
    in_old_last = in_old & ~(in_old >> 1);
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      old_end |= in_old_last[rec] ? in_end[rec] : '0;
      old_count += IndexWidth'(in_old[rec]);
    end
  end

  assign in_new_trigger = in_trigger & ~in_old;
  assign skip           = ready_q && |in_old;
  assign skip_all       = skip && (in_mask & ~in_old) == '0;

  // records left over from a bundle, and the packing loop

  mask_t pending_q;
  mask_t first_trigger_q;
  logic [NumRecs-1:0][RecBits-1:0] data_q;
  pd_ts_t [NumRecs-1:0] ts_q;
  offset_t [NumRecs-1:0] end_q;
  offset_t [NumRecs-1:0] start_q;
  offset_t total_q;
  logic [IndexWidth-1:0] count_q;
  offset_t base_q;
  offset_t chunk_limit_q;
  limit_t block_limit_q;
  room_t cross_room_q;
  logic sync_due_q;
  logic limit_next_q;
  logic [63:0] bundle_records_q;
  pd_ts_t last_ts_q;
  logic [31:0] sync_seq_q;
  logic trigger_seen_q;

  // the bundle that the loop works on in this clock
  mask_t cur_pending;
  mask_t cur_last;
  mask_t cur_first_trigger;
  offset_t [NumRecs-1:0] cur_end;
  offset_t [NumRecs-1:0] cur_start;
  offset_t cur_total;
  logic [IndexWidth-1:0] cur_count;
  logic [NumRecs-1:0][RecBits-1:0] cur_data;
  pd_ts_t [NumRecs-1:0] cur_ts;
  offset_t [NumRecs-1:0] in_start;

  always_comb begin
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      in_start[rec] = (rec == 0) ? '0 : in_end[rec-1];
      cur_ts[rec]   = ready_q ? in_slots[rec].ts : ts_q[rec];
    end
  end

  // The last time stamp leaves out the bundle last taken into the loop, which
  // is folded in at the next clock of a high ready, so that no enable waits
  // for the bundle's finish. The bundle's records stay in ts_q until then.
  pd_ts_t folded_ts;

  always_comb begin
    folded_ts = last_ts_q;
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      if (count_q == IndexWidth'(rec + 1)) begin
        folded_ts = ts_q[rec];
      end
    end
  end

  assign cur_pending       = ready_q ? in_mask : pending_q;
  assign cur_last          = cur_pending & ~(cur_pending >> 1);
  assign cur_first_trigger = ready_q ? in_first_trigger : first_trigger_q;
  assign cur_end           = ready_q ? in_end : end_q;
  assign cur_start         = ready_q ? in_start : start_q;
  assign cur_total         = ready_q ? (bundle_load ? in_end[NumRecs-1] : '0) : total_q;
  assign cur_count         = ready_q ? in_count : count_q;
  assign cur_data          = ready_q ? in_data : data_q;

  logic hold_start;
  logic hold;
  logic line_pad_due_q;
  logic line_pad;
  logic line_pad_end;
  mask_t fits;
  mask_t block_fits;
  mask_t ends_block;
  mask_t rest;
  mask_t cross_first;
  mask_t behind_fits;
  mask_t take;
  mask_t left;
  mask_t last;
  logic any_take;
  logic block_within_chunk;
  logic cross_trigger_ok;
  logic crossing;
  logic finish;
  logic pad;
  logic fill;
  logic block_end;
  logic sync_now;
  logic sync_place;
  logic sync_due_next;
  logic sync_due_finish;
  logic sync_due_held;
  logic fill_last;
  offset_t end_last;
  offset_t base_after;
  offset_t cross_start;
  offset_t room_finish;
  room_t cross_room_base;

  // A trigger record holds back the next block start until the buffer has
  // placed its freeze point, because that point decides whether the new
  // block may be written at all.
  assign hold_start = sync_due_q && trigger_seen_q && !settled_q;
  assign hold       = hold_start || hold_i;

  // A flush request pads the open line once the loop is between bundles, so
  // that the drain can send it. The pad reaches the block end when the open
  // line is the block's last.
  assign line_pad = line_pad_due_q && !hold && cur_pending == '0 && !sync_due_q &&
      block_limit_q[FillWidth-1:0] != '0;
  assign line_pad_end = line_pad && block_limit_q < limit_t'(LineBytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_pad_due_q <= 1'b0;
    end else if (!capturing_i) begin
      line_pad_due_q <= 1'b0;
    end else if (flush_i) begin
      line_pad_due_q <= 1'b1;
    end else if (!hold && cur_pending == '0) begin
      line_pad_due_q <= 1'b0;
    end
  end

  // The fit of a new bundle and of the records left over are compared
  // apart, so the choice between them comes after the compares.
  mask_t in_fits;
  mask_t held_fits;
  mask_t in_block_fits;
  mask_t held_block_fits;
  mask_t in_ends_block;
  mask_t held_ends_block;

  always_comb begin
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      in_block_fits[rec] = limit_t'(in_end[rec]) <= block_limit_q;
      held_block_fits[rec] = limit_t'(end_q[rec]) <= block_limit_q;
      in_fits[rec] = (in_end[rec] <= chunk_limit_q) && in_block_fits[rec];
      held_fits[rec] = (end_q[rec] <= chunk_limit_q) && held_block_fits[rec];
      in_ends_block[rec] = limit_t'(in_end[rec]) == block_limit_q;
      held_ends_block[rec] = limit_t'(end_q[rec]) == block_limit_q;
    end
  end

  assign fits       = ready_q ? in_fits : held_fits;
  assign block_fits = ready_q ? in_block_fits : held_block_fits;
  assign ends_block = ready_q ? in_ends_block : held_ends_block;

  // Records past a block end that ends within the chunk go behind the next
  // block's sync record in the same clock. A run from the first of them fits
  // when its bytes fit the room of the chunk behind that sync record, which
  // cross_room_q holds from the clock before.
  logic [NumRecs-1:0][NumRecs-1:0] in_run_fits;
  logic [NumRecs-1:0][NumRecs-1:0] held_run_fits;
  logic [NumRecs-1:0][NumRecs-1:0] run_fits;
  offset_t cross_room;
  room_t cross_room_full;

  // The fill of the open line is the block end's distance short of a whole
  // line, so the window's bytes past the chunk come from the loop's own
  // registers, ahead of the run sums.
  if (WindowSync) begin : g_window_room
    room_t window_slack;

    assign window_slack    = room_t'(FillWidth'(block_limit_q[FillWidth-1:0] + ~base_q[FillWidth-1:0]));
    assign cross_room_full = cross_room_q + window_slack;
  end else begin : g_chunk_room
    assign cross_room_full = cross_room_q;
  end

  assign cross_room = offset_t'(cross_room_full);

  always_comb begin
    in_run_fits   = '0;
    held_run_fits = '0;
    for (int unsigned first = 0; first < NumRecs; first++) begin
      for (int unsigned rec = first; rec < NumRecs; rec++) begin
        in_run_fits[first][rec]   = in_run[first][rec] <= cross_room;
        held_run_fits[first][rec] = end_q[rec] - start_q[first] <= cross_room;
      end
    end
  end

  assign run_fits = ready_q ? in_run_fits : held_run_fits;

  assign block_within_chunk = block_limit_q <= limit_t'(chunk_limit_q);
  assign rest        = cur_pending & ~block_fits;
  assign cross_first = rest & ~(rest << 1);

  always_comb begin
    behind_fits = '0;
    cross_start = '0;
    for (int unsigned first = 0; first < NumRecs; first++) begin
      behind_fits |= cross_first[first] ? run_fits[first] : '0;
      cross_start |= cross_first[first] ? cur_start[first] : '0;
    end
  end

  // A clock may end a block and start the next unless the ring ends capture
  // at that start, or the freeze point is still open after a trigger record,
  // or the first trigger record lies ahead of the block end, because the
  // ring takes the trigger's line in the block of the clock.
  assign cross_trigger_ok = trigger_seen_q ? settled_q :
      (cur_first_trigger & cur_pending & block_fits) == '0;
  assign crossing = pad && !limit_next_q && cross_trigger_ok && !cross_room_full[RoomWidth-1];

  assign take = cur_pending & fits & {NumRecs{!hold && !skip}} |
      rest & behind_fits & {NumRecs{crossing}};
  assign left = cur_pending & ~take;
  assign last = take & ~(take >> 1);
  assign any_take = |take;
  // the bundle is done when its last record is taken
  assign finish = cur_pending == '0 || !hold && !skip && |(cur_last & fits) ||
      crossing && |(cur_last & behind_fits);
  assign pad = |rest && !hold && !skip && block_within_chunk;
  assign fill = |(last & ends_block);
  assign block_end = pad || fill || line_pad_end;
  assign sync_now = sync_due_q && !hold && !skip && |cur_pending;
  assign sync_place = sync_now || crossing;
  // A finished bundle's last record is its last pending one, and a block
  // that ends with records left over is padded, so neither case of the next
  // sync flag waits for the take.
  assign fill_last = |(cur_last & ends_block);
  assign sync_due_finish = (pad || fill_last || line_pad_end) && !crossing || (sync_due_q && !sync_now);
  assign sync_due_held = pad && !crossing || (sync_due_q && !sync_now);
  assign sync_due_next = finish ? sync_due_finish : sync_due_held;
  assign room_finish = sync_due_finish ? sync_chunk_room : ChunkRoom;

  always_comb begin
    end_last = '0;
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      end_last |= last[rec] ? cur_end[rec] : '0;
    end
  end

  assign base_after = any_take ? end_last : base_q;

  // The limits that follow from each record ending the clock are summed
  // beside the compares, so the take only picks one of them.
  offset_t chunk_after;
  room_t cross_room_after;

  always_comb begin
    offset_t chunk_end;
    offset_t chunk_end_sync;
    room_t   room_end;
    chunk_end      = '0;
    chunk_end_sync = '0;
    room_end       = '0;
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      chunk_end      |= last[rec] ? cur_end[rec] + ChunkRoom : '0;
      chunk_end_sync |= last[rec] ? cur_end[rec] + sync_chunk_room : '0;
      room_end       |= last[rec] ? cross_room_base + room_t'(cur_end[rec]) : '0;
    end
    if (any_take) begin
      chunk_after      = sync_due_held ? chunk_end_sync : chunk_end;
      cross_room_after = room_end;
    end else begin
      chunk_after      = sync_due_held ? base_q + sync_chunk_room : base_q + ChunkRoom;
      cross_room_after = cross_room_base + room_t'(base_q);
    end
  end

  // the record count after the clock, summed both ways before the choice
  logic [63:0] records_finished;
  logic [63:0] records_skipped;

  assign records_finished = bundle_records_q + 64'(cur_count);
  assign records_skipped  = bundle_records_q - 64'(old_count);

  // The room behind a sync record placed at the block end is formed a clock
  // ahead from the next base and block limit, as the chunk limit less the
  // block limit and the sync record. It is exact whenever the block ends
  // within the chunk, which never happens in the clock after a block end.
  assign cross_room_base = room_t'(ChunkBytes) - room_t'(sync_bytes) - room_t'(block_limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q          <= 1'b0;
      pending_q        <= '0;
      first_trigger_q  <= '0;
      end_q            <= '0;
      start_q          <= '0;
      total_q          <= '0;
      count_q          <= '0;
      base_q           <= '0;
      chunk_limit_q    <= SyncChunkRoom;
      block_limit_q    <= BlockRoom;
      cross_room_q     <= room_t'(ChunkBytes) - room_t'(BlockBytes);
      sync_due_q       <= 1'b1;
      limit_next_q     <= 1'b1;
      bundle_records_q <= '0;
      last_ts_q        <= '0;
      sync_seq_q       <= '0;
      trigger_seen_q   <= 1'b0;
    end else if (!capturing_i) begin
      ready_q          <= 1'b1;
      pending_q        <= '0;
      first_trigger_q  <= '0;
      total_q          <= '0;
      count_q          <= '0;
      base_q           <= '0;
      chunk_limit_q    <= sync_chunk_room;
      block_limit_q    <= block_room;
      cross_room_q     <= room_t'(ChunkBytes) - room_t'(BlockBytes);
      sync_due_q       <= 1'b1;
      limit_next_q     <= 1'b1;
      bundle_records_q <= '0;
      last_ts_q        <= '0;
      sync_seq_q       <= '0;
      trigger_seen_q   <= 1'b0;
    end else begin
      ready_q      <= finish;
      sync_due_q   <= sync_due_next;
      if (ready_q) begin
        last_ts_q <= folded_ts;
      end
      limit_next_q <= sync_place ? limit_block_i == sync_seq_q + 1'b1 : limit_block_i == sync_seq_q;
      if (sync_place) begin
        sync_seq_q <= sync_seq_q + 1'b1;
      end
      if (|(take & cur_first_trigger)) begin
        trigger_seen_q <= 1'b1;
      end

      // a new bundle is kept whole, and its records leave by the pending mask
      if (ready_q) begin
        first_trigger_q <= in_first_trigger;
        end_q           <= in_end;
        start_q         <= in_start;
        total_q         <= in_end[NumRecs-1];
        count_q         <= in_count;
      end

      if (finish) begin
        pending_q        <= '0;
        bundle_records_q <= records_finished;
        base_q        <= '0;
        chunk_limit_q <= room_finish;
        if (line_pad) begin
          cross_room_q <= cross_room_base + room_t'(block_limit_q[FillWidth-1:0]);
        end else begin
          cross_room_q <= cross_room_base + room_t'(cur_total);
        end
        if (crossing) begin
          block_limit_q <= limit_t'(cross_start) + block_room - limit_t'(cur_total);
        end else if (fill_last || line_pad_end) begin
          block_limit_q <= block_room;
        end else if (line_pad) begin
          block_limit_q <= block_limit_q - limit_t'(block_limit_q[FillWidth-1:0]);
        end else begin
          block_limit_q <= block_limit_q - limit_t'(cur_total);
        end
      end else begin
        pending_q     <= left;
        base_q        <= base_after;
        chunk_limit_q <= chunk_after;
        cross_room_q  <= cross_room_after;
        if (block_end) begin
          block_limit_q <= limit_t'(cross_start) + block_room;
        end
      end

      // a bundle with old records, taken up from their end, or dropped whole
      if (skip_all) begin
        ready_q   <= 1'b1;
        pending_q <= '0;
      end else if (skip) begin
        pending_q        <= in_mask & ~in_old;
        first_trigger_q  <= in_new_trigger & ~(in_new_trigger - 1'b1);
        base_q           <= old_end;
        chunk_limit_q    <= sync_due_held ? old_end + sync_chunk_room : old_end + ChunkRoom;
        block_limit_q    <= block_limit_q + limit_t'(old_end);
        cross_room_q     <= cross_room_base;
        bundle_records_q <= records_skipped;
      end
    end
  end

  // The data loads in every clock of a high ready, so that the merger's
  // valid does not drive the enable of every data flip-flop. Data loaded
  // without a bundle is never read, because its pending bits are clear.
  always_ff @(posedge clk_i) begin
    if (ready_q) begin
      data_q <= in_data;
      for (int unsigned rec = 0; rec < NumRecs; rec++) begin
        ts_q[rec] <= in_old[rec] ? folded_ts : in_slots[rec].ts;
      end
    end
  end

  // The records stamped before the stop have all been packed once the loop
  // is empty and the lowest record still to come has passed the stop. The
  // flag is a clock late, so the lines of the last records taken are out
  // by the time the ring sees it.
  pd_itime_t lowest_next;
  logic stop_passed_q;

  assign lowest_next = in_valid_i ? in_recs_i[0].itime : in_bound_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_passed_q <= 1'b0;
    end else begin
      stop_passed_q <= ready_q && lowest_next >= stop_itime_q;
    end
  end

  assign stop_passed_o = stop_passed_q;

  // sync record and per-record offsets in the chunk

  logic [IndexWidth-1:0] head;
  logic [IndexWidth-1:0] cross_index;
  logic [IndexWidth-1:0] sync_index;
  logic [IndexWidth-1:0] consumed;
  logic [IndexWidth-1:0] trigger_index;
  pd_ts_t sync_ts;
  logic [63:0] sync_count;
  logic [SyncBits-1:0] sync_record;
  offset_t place_base;
  offset_t cross_base;
  place_t [NumRecs-1:0] place_offset;
  logic [BytesWidth-1:0] pad_bytes;
  logic [ClosedWidth-1:0] sync_line_next;

  always_comb begin
    head = IndexWidth'(NumRecs);
    cross_index = '0;
    consumed = cur_count;
    trigger_index = '0;
    for (int rec = NumRecs - 1; rec >= 0; rec--) begin
      if (cur_pending[rec]) begin
        head = IndexWidth'(rec);
      end
      if (cross_first[rec]) begin
        cross_index = IndexWidth'(rec);
      end
      if (left[rec]) begin
        consumed = IndexWidth'(rec);
      end
      if (cur_first_trigger[rec]) begin
        trigger_index = IndexWidth'(rec);
      end
    end
  end

  // The sync record of a block that starts behind a block end in the clock
  // is taken at the first record past that end. A sync record due at the
  // chunk start rules out a block end in the chunk, so the due flag picks.
  assign sync_index = sync_due_q ? head : cross_index;

  always_comb begin
    sync_ts = ready_q ? folded_ts : last_ts_q;
    for (int unsigned rec = 1; rec < NumRecs; rec++) begin
      if (sync_index == IndexWidth'(rec)) begin
        sync_ts = cur_ts[rec-1];
      end
    end
  end

  // Codec context of each subchannel in packed order. Every coded record
  // carries its subchannel's context after it in the bytes past its length.
  logic [Cfg.NumSubch-1:0][CtxBits-1:0] sync_context;

  if (Cfg.HasCodec) begin : g_context
    ctx_t      [    NumRecs-1:0] in_ctx;
    mask_t                       in_coded;
    pd_subch_t [    NumRecs-1:0] in_subch;
    ctx_t      [    NumRecs-1:0] rec_ctx_q;
    mask_t                       rec_coded_q;
    pd_subch_t [    NumRecs-1:0] rec_subch_q;
    ctx_t      [Cfg.NumSubch-1:0] packed_ctx_q;
    ctx_t      [    NumRecs-1:0] cur_ctx;
    mask_t                       cur_coded;
    pd_subch_t [    NumRecs-1:0] cur_subch;
    ctx_t      [Cfg.NumSubch-1:0] folded_ctx;
    ctx_t      [Cfg.NumSubch-1:0] base_ctx;

    always_comb begin
      for (int unsigned rec = 0; rec < NumRecs; rec++) begin
        in_ctx[rec]   = in_recs_i[rec].data[CmdRecBytes*8+:CtxBits];
        in_coded[rec] = in_recs_i[rec].cls == CLS_COMMAND;
        in_subch[rec] = in_recs_i[rec].subch;
      end
    end

    assign cur_ctx   = ready_q ? in_ctx : rec_ctx_q;
    // the sync record of a crossing clock can take the context of records of
    // a new bundle, which holds none with the codec off
    assign cur_coded = ready_q ? in_mask & in_coded & {NumRecs{codec_i}} : rec_coded_q;
    assign cur_subch = ready_q ? in_subch : rec_subch_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_coded_q  <= '0;
        packed_ctx_q <= '0;
      end else if (!capturing_i || !codec_i) begin
        rec_coded_q  <= '0;
        packed_ctx_q <= '0;
      end else begin
        if (ready_q) begin
          packed_ctx_q <= folded_ctx;
          rec_coded_q  <= in_mask & in_coded & ~in_old;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (ready_q) begin
        rec_ctx_q   <= in_ctx;
        rec_subch_q <= in_subch;
      end
    end

    // The packed context leaves out the bundle last taken into the loop, which
    // is folded in at the next clock of a high ready, once the loop is done
    // with it. Its enable is then a register and not the bundle's finish.
    always_comb begin
      folded_ctx = packed_ctx_q;
      for (int unsigned rec = 0; rec < NumRecs; rec++) begin
        if (rec_coded_q[rec] && 32'(rec_subch_q[rec]) < Cfg.NumSubch) begin
          folded_ctx[rec_subch_q[rec]] = rec_ctx_q[rec];
        end
      end
    end

    assign base_ctx = ready_q ? folded_ctx : packed_ctx_q;

    always_comb begin
      sync_context = base_ctx;
      for (int unsigned rec = 0; rec < NumRecs; rec++) begin
        if (IndexWidth'(rec) < sync_index && cur_coded[rec] && 32'(cur_subch[rec]) < Cfg.NumSubch) begin
          sync_context[cur_subch[rec]] = cur_ctx[rec];
        end
      end
    end
  end else begin : g_no_context
    assign sync_context = '0;
  end

  assign sync_count = bundle_records_q + 64'(sync_index);
  assign sync_record = SyncBits'({
    sync_context,
    sync_count,
    sync_ts,
    sync_seq_q,
    16'(codec_i ? CtxBytes : 0),
    SyncFlags | 8'(codec_i),
    KIND_SYNC
  });
  // Records past the block end follow the pad and the next sync record, so
  // they take a base of their own.
  assign place_base = (sync_now ? sync_bytes : '0) - base_q;
  assign cross_base = offset_t'(block_limit_q - limit_t'(base_q)) + sync_bytes - cross_start;

  // A record past the block end goes behind the sync record by the bytes of
  // the records from the first past the end up to it. The run sums give these
  // for every first record, so no adder waits for the choice of the first.
  place_t cross_lead;
  place_t [NumRecs-1:0] cross_offset;

  assign cross_lead = place_t'(pad_bytes) + place_t'(sync_bytes);

  always_comb begin
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      place_t ahead;
      ahead = '0;
      for (int unsigned first = 0; first < rec; first++) begin
        if (cross_first[first]) begin
          ahead = place_t'(ready_q ? in_run[first][rec-1] : start_q[rec] - start_q[first]);
        end
      end
      cross_offset[rec] = cross_lead + ahead;
      place_offset[rec] = block_fits[rec] ? place_t'(cur_start[rec] + place_base) : cross_offset[rec];
    end
  end

  // A pad clock ends exactly at the block end, where a crossing clock places
  // the sync record. The block end is at a line start, so the line of the
  // window that it opens is the pad's bytes rounded up to lines, whatever
  // the open line's fill.
  assign pad_bytes = line_pad ? BytesWidth'(block_limit_q[FillWidth-1:0]) :
      BytesWidth'(block_limit_q - limit_t'(base_q));
  assign sync_line_next = ClosedWidth'((TotalWidth'(pad_bytes) + TotalWidth'(LineBytes - 1)) >> FillWidth);

  // placement register

  logic place_valid_q;
  mask_t place_take_q;
  logic [NumRecs-1:0][RecBits-1:0] place_data_q;
  place_t [NumRecs-1:0] place_offset_q;
  logic place_sync_q;
  logic [SyncBits-1:0] place_sync_record_q;
  logic place_pad_q;
  logic [BytesWidth-1:0] place_pad_bytes_q;
  logic [ClosedWidth-1:0] place_sync_line_q;
  offset_t place_end_q;
  offset_t place_base_q;
  logic [BytesWidth-1:0] place_bytes;
  logic place_block_end_q;
  logic [31:0] place_records_base_q;
  logic [IndexWidth-1:0] place_consumed_q;
  logic place_trigger_q;
  logic [31:0] place_trigger_count_q;
  mask_t place_first_trigger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_valid_q     <= 1'b0;
      place_take_q      <= '0;
      place_sync_q      <= 1'b0;
      place_block_end_q <= 1'b0;
      place_trigger_q   <= 1'b0;
    end else begin
      place_valid_q     <= capturing_i && (any_take || pad || line_pad);
      place_take_q      <= capturing_i ? take : '0;
      place_sync_q      <= capturing_i && sync_place;
      place_block_end_q <= capturing_i && block_end;
      place_trigger_q   <= capturing_i && |(take & cur_first_trigger) && !trigger_seen_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // loads for any pending record, which settles long before the take
    if (cur_pending != '0) begin
      place_data_q <= cur_data;
    end
    place_offset_q         <= place_offset;
    place_sync_record_q    <= sync_record;
    place_pad_q            <= pad && !crossing || line_pad;
    place_pad_bytes_q      <= pad_bytes;
    place_sync_line_q      <= crossing ? sync_line_next : '0;
    place_end_q            <= base_after;
    place_base_q           <= crossing ? cross_base : place_base;
    place_records_base_q   <= bundle_records_q[31:0];
    place_consumed_q       <= consumed;
    place_trigger_count_q  <= bundle_records_q[31:0] + 32'(trigger_index);
    place_first_trigger_q  <= cur_first_trigger;
  end

  assign place_bytes = place_pad_q ? place_pad_bytes_q : BytesWidth'(place_end_q + place_base_q);

  // Records are placed straight into the window behind the open line, so no
  // register sits between the placement and the line outputs. A sync record
  // always opens a line, so it goes in at the first byte of a line: byte 0
  // at the start of a chunk, or the line of the block end.
  logic [FillWidth-1:0] fill_q;
  logic [LineIndexWidth-1:0] line_q;
  logic [LinePosWidth-1:0] line_pos;
  logic [LineBits-1:0] open_q;
  logic [TotalWidth-1:0] total;
  logic [ClosedWidth-1:0] closed;
  logic [ClosedWidth-1:0] sync_line;
  logic [WindowBits-1:0] window;
  logic [LineBits-1:0] open_next;
  logic [ClosedWidth-1:0] trigger_step;
  logic capture_start;
  logic capturing_q;

  assign line_pos  = line_q[LinePosWidth-1:0];
  assign total     = TotalWidth'(fill_q) + place_bytes;
  assign closed    = total[TotalWidth-1:FillWidth];
  assign sync_line = place_sync_line_q;

  always_comb begin
    window = WindowBits'(open_q);
    for (int unsigned line = 0; line <= LinesPerClock; line++) begin
      if (place_sync_q && sync_line == ClosedWidth'(line)) begin
        window |= WindowBits'(place_sync_record_q) << (line * LineBits);
      end
    end
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      if (place_take_q[rec]) begin
        window |= WindowBits'(place_data_q[rec]) << (8 * (TotalWidth'(fill_q) + TotalWidth'(place_offset_q[rec])));
      end
    end
  end

  always_comb begin
    open_next = window[0+:LineBits];
    for (int unsigned line = 1; line <= LinesPerClock; line++) begin
      if (closed == ClosedWidth'(line)) begin
        open_next = window[line*LineBits+:LineBits];
      end
    end
  end

  always_comb begin
    place_t trigger_offset;
    trigger_offset = '0;
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      trigger_offset |= place_first_trigger_q[rec] ? place_offset_q[rec] : '0;
    end
    trigger_step = ClosedWidth'((TotalWidth'(fill_q) + TotalWidth'(trigger_offset)) >> FillWidth);
  end

  assign capture_start = capturing_i && !capturing_q;

  // output register

  logic [LinesPerClock-1:0] line_valid_q;
  logic [LinesPerClock-1:0][LineBits-1:0] line_data_q;
  logic open_valid_q;
  logic [LinePosWidth-1:0] line_pos_out_q;
  logic [31:0] block_seq_q;
  logic [31:0] records_q;
  logic block_start_q;
  logic [31:0] block_count_q;
  logic block_end_q;
  logic trigger_q;
  logic [31:0] trigger_count_q;
  logic [LinePosWidth-1:0] trigger_pos_q;

  logic update;

  assign update = capturing_i && place_valid_q;

  // SRAM bank, line within the bank and write enable of every line written
  // in this clock, so that the buffer only steers them onto its banks. The
  // line index runs on across a block end, into the next block of the SRAM.
  logic [NumWrites-1:0] write_valid;
  logic [NumWrites-1:0][LineIndexWidth-1:0] write_line;
  logic [BufferBanks-1:0] bank_write;
  logic [BufferBanks-1:0][NumWrites-1:0] bank_select;
  logic [BufferBanks-1:0][BankAddrWidth-1:0] bank_addr;
  logic [BufferBanks-1:0] bank_write_q;
  logic [BufferBanks-1:0][NumWrites-1:0] bank_select_q;
  logic [BufferBanks-1:0][BankAddrWidth-1:0] bank_addr_q;
  logic [LineIndexWidth-1:0] fill_line_q;

  always_comb begin
    for (int unsigned line = 0; line < LinesPerClock; line++) begin
      write_valid[line] = update && closed > ClosedWidth'(line);
      write_line[line]  = line_q + LineIndexWidth'(line);
    end
    write_valid[LinesPerClock] = update && total[FillWidth-1:0] != '0;
    write_line[LinesPerClock]  = line_q + LineIndexWidth'(closed);
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BufferBanks; bank++) begin
      bank_addr[bank] = '0;
      for (int unsigned write = 0; write < NumWrites; write++) begin
        bank_select[bank][write] = write_valid[write] &&
            write_line[write][BankWidth-1:0] == BankWidth'(bank);
        if (bank_select[bank][write]) begin
          bank_addr[bank] = write_line[write][LineIndexWidth-1:BankWidth];
        end
      end
      bank_write[bank] = |bank_select[bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_write_q  <= '0;
      bank_select_q <= '0;
      bank_addr_q   <= '0;
      fill_line_q   <= '0;
    end else begin
      bank_write_q  <= bank_write;
      bank_select_q <= bank_select;
      bank_addr_q   <= bank_addr;
      if (update) begin
        fill_line_q <= line_q + LineIndexWidth'(closed);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capturing_q      <= 1'b0;
      line_valid_q     <= '0;
      open_valid_q     <= 1'b0;
      fill_q           <= '0;
      line_q           <= '0;
      line_pos_out_q   <= '0;
      block_seq_q      <= '0;
      records_q        <= '0;
      block_start_q    <= 1'b0;
      block_count_q    <= '0;
      block_end_q      <= 1'b0;
      trigger_q        <= 1'b0;
      trigger_count_q  <= '0;
      trigger_pos_q    <= '0;
    end else begin
      capturing_q <= capturing_i;
      for (int unsigned line = 0; line < LinesPerClock; line++) begin
        line_valid_q[line] <= update && closed > ClosedWidth'(line);
      end
      open_valid_q  <= update && total[FillWidth-1:0] != '0;
      block_start_q <= update && place_sync_q;
      block_end_q   <= update && place_block_end_q;
      trigger_q     <= update && place_trigger_q;
      if (capture_start) begin
        fill_q           <= '0;
        line_q           <= '0;
        line_pos_out_q   <= '0;
        block_seq_q      <= '0;
        records_q        <= '0;
        block_count_q    <= '0;
        trigger_count_q  <= '0;
        trigger_pos_q    <= '0;
      end else if (update) begin
        fill_q           <= total[FillWidth-1:0];
        line_pos_out_q   <= line_pos;
        line_q           <= line_q + LineIndexWidth'(closed);
        records_q        <= place_records_base_q + 32'(place_consumed_q);
        if (place_sync_q) begin
          block_seq_q   <= place_sync_record_q[63:32];
          block_count_q <= place_sync_record_q[159:128];
        end
        if (place_trigger_q) begin
          trigger_count_q <= place_trigger_count_q;
          trigger_pos_q   <= line_pos + LinePosWidth'(trigger_step);
        end
      end
    end
  end

  // line data carries no reset; the open line is cleared when capture starts
  always_ff @(posedge clk_i) begin
    if (capture_start) begin
      open_q <= '0;
    end else if (update) begin
      for (int unsigned line = 0; line < LinesPerClock; line++) begin
        line_data_q[line] <= window[line*LineBits+:LineBits];
      end
      open_q <= open_next;
    end
  end

  always_comb begin
    for (int unsigned line = 0; line < LinesPerClock; line++) begin
      lines_o[line].valid = line_valid_q[line];
      lines_o[line].data  = line_data_q[line];
    end
  end

  assign open_line_o.valid = open_valid_q;
  assign open_line_o.data  = open_q;
  assign records_o         = records_q;
  assign block_seq_o       = block_seq_q;
  assign line_pos_o        = line_pos_out_q;
  assign block_start_o     = block_start_q;
  assign block_count_o     = block_count_q;
  assign block_end_o       = block_end_q;
  assign trigger_o         = trigger_q;
  assign trigger_count_o   = trigger_count_q;
  assign trigger_pos_o     = trigger_pos_q;
  assign bank_write_o      = bank_write_q;
  assign bank_select_o     = bank_select_q;
  assign bank_addr_o       = bank_addr_q;
  assign fill_line_o       = fill_line_q;

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.TsWidth >= RawTsWidth && Cfg.TsWidth <= TsMaxWidth);
    assert (LinesPerClock >= 2 && LinesPerClock < (1 << ClosedWidth));
    assert (ChunkBytes >= NumRecs * RawRecBytes + SyncBytes);
    assert (!WindowSync || WindowBytes - 1 >= LineBytes + SyncBytes + CtxBytes + MaxRecBytes);
  end

  // the sync record and a coded record of the largest size share the first chunk
  ap_sync_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    codec_i |-> 32'(sync_bytes) + CmdRecBytes <= ChunkBytes)
  else $error("pd_packer: sync record of %0d bytes leaves no room in the chunk", sync_bytes);

  // input handshake
  ap_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_recs_i
  ))
  else $error("pd_packer: bundle changed while stalled");

  ap_input_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_mask_prefix_ok(
      in_recs_i
  ))
  else $error("pd_packer: valid records not packed from index 0");

  ap_input_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_lengths_ok(in_recs_i))
  else $error("pd_packer: valid record of 0 or over %0d bytes", MaxRecBytes);

  ap_ready_in_reset :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !in_ready_o)
  else $error("pd_packer: ready in the first clock after reset");

  // a high ready promises that the loop holds nothing, and a low one that it does
  ap_ready_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> pending_q == '0)
  else $error("pd_packer: ready while records are left over");

  ap_low_ready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capturing_i && !ready_q |-> pending_q != '0)
  else $error("pd_packer: ready low with no records left over");

  // packing loop
  ap_pending_one_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((pending_q + (pending_q & -pending_q)) & pending_q) == '0)
  else $error("pd_packer: pending records are not one run");

  ap_take_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    left == '0 || (take & ~((left & -left) - 1'b1)) == '0)
  else $error("pd_packer: a record was taken behind one left over");

  ap_no_take_on_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_start |-> take == '0 && !pad)
  else $error("pd_packer: block started before the trigger settled");

  ap_finish_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish == (left == '0))
  else $error("pd_packer: bundle finished with records %b left over", left);

  ap_sync_due_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sync_due_next == (block_end && !crossing || (sync_due_q && !sync_now)) &&
      (finish -> fill == fill_last))
  else $error("pd_packer: next sync flag misjudged");

  // A clock that ends a block and starts the next never starts the block at
  // which the ring ends capture, never while the freeze point is open after
  // a trigger record, and never takes the first trigger record ahead of the
  // block end.
  ap_cross_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capturing_i && crossing |-> sync_seq_q != limit_block_i && !(trigger_seen_q && !settled_q) &&
      (trigger_seen_q || (take & ~rest & cur_first_trigger) == '0))
  else $error("pd_packer: block %0d started behind a block end in the clock (limit %0d)",
              sync_seq_q, limit_block_i);

  ap_cross_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capturing_i && !sync_due_q && block_within_chunk |->
      cross_room_q == room_t'(chunk_limit_q) - room_t'(block_limit_q) - room_t'(sync_bytes))
  else $error("pd_packer: room behind the block end %0d, expected %0d", $signed(cross_room_q),
              $signed(room_t'(chunk_limit_q) - room_t'(block_limit_q) - room_t'(sync_bytes)));

  // a clock that starts a block may reach the window's last byte where the
  // sync record is long, and every other clock stays within the chunk
  logic place_window_q;

  always_ff @(posedge clk_i) begin
    place_window_q <= WindowSync && sync_place;
  end

  ap_chunk_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    place_valid_q |-> place_bytes != '0 && (place_window_q ?
      32'(fill_q) + 32'(place_bytes) < WindowBytes : place_bytes <= BytesWidth'(ChunkBytes)))
  else $error("pd_packer: chunk of %0d bytes from fill %0d", place_bytes, fill_q);

  // the window's bytes past the chunk follow the open line's fill
  if (WindowSync) begin : g_window_checks
    room_t window_slack_q;

    always_ff @(posedge clk_i) begin
      window_slack_q <= g_window_room.window_slack;
    end

    ap_window_slack :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      place_valid_q && place_sync_q && place_block_end_q |->
        window_slack_q == room_t'(LineBytes - 1) - room_t'(fill_q))
    else $error("pd_packer: %0d bytes of the window past the chunk, fill %0d", window_slack_q, fill_q);

    // a block end at the open line's end leaves room for the sync record and
    // a record of the largest size behind it
    ap_window_cross_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      capturing_i && !sync_due_q && block_within_chunk &&
        block_limit_q - limit_t'(base_q) <= limit_t'(LineBytes) |->
        !cross_room_full[RoomWidth-1] && cross_room_full >= room_t'(MaxRecBytes))
    else $error("pd_packer: room of %0d bytes behind a block end at the open line's end",
                $signed(cross_room_full));
  end

  // no record stamped before the start is taken, and no old trigger counts
  pd_itime_t [NumRecs-1:0] itime_q;

  always_ff @(posedge clk_i) begin
    if (ready_q) begin
      for (int unsigned rec = 0; rec < NumRecs; rec++) begin
        itime_q[rec] <= in_recs_i[rec].itime;
      end
    end
  end

  for (genvar rec = 0; rec < NumRecs; rec++) begin : g_start_checks
    ap_taken_after_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      capturing_i && take[rec] |-> (ready_q ? in_recs_i[rec].itime : itime_q[rec]) >= start_itime_q)
    else $error("pd_packer: record %0d taken from before the start at %0d", rec, start_itime_q);
  end

  ap_old_records_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_old & (in_old + 1'b1)) == '0)
  else $error("pd_packer: records from before the start do not lead their bundle");

  // once capture has ended after a software stop, nothing stamped before
  // the stop is still on its way to the packer, unless a stopped drain
  // ended it
  logic stop_drain_q;
  logic stop_ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_drain_q <= 1'b0;
      stop_ended_q <= 1'b0;
    end else if (capturing_i) begin
      stop_drain_q <= !intake_i && capturing_q;
      stop_ended_q <= 1'b0;
    end else if (capturing_q) begin
      stop_ended_q <= stop_drain_q && !hold_i;
    end
  end

  ap_stop_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop_ended_q && in_valid_i |-> in_recs_i[0].itime >= stop_itime_q)
  else $error("pd_packer: record at %0d from before the stop at %0d left after the end of capture",
              in_recs_i[0].itime, stop_itime_q);

  ap_sync_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_now |-> any_take && !block_end)
  else $error("pd_packer: sync record without a record behind it");

  ap_cross_at_block_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crossing |-> !sync_due_q && block_end)
  else $error("pd_packer: sync record placed behind no block end");

  // lines
  ap_open_zero_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capturing_q |-> (open_q >> (8 * fill_q)) == '0)
  else $error("pd_packer: open line holds bytes past its fill");

  // the sync record goes in right after the open line's bytes and the pad
  logic [BytesWidth-1:0] sync_pad_q;

  always_ff @(posedge clk_i) begin
    sync_pad_q <= crossing ? pad_bytes : '0;
  end

  ap_sync_at_block_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    place_valid_q && place_sync_q |->
      TotalWidth'(fill_q) + TotalWidth'(sync_pad_q) == TotalWidth'(sync_line) << FillWidth &&
      line_pos + LinePosWidth'(sync_line) == '0)
  else $error("pd_packer: sync record not at the start of a block");

  // the lines of one clock reach past one block end at most, the one that
  // the sync record of a crossing clock follows
  ap_lines_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    place_valid_q |-> (place_sync_q && place_block_end_q) ?
      7'(line_pos) + 7'(sync_line) == 7'(LinesPerBlock) && closed >= sync_line :
      7'(line_pos) + 7'(closed) <= 7'(LinesPerBlock) &&
      ((7'(line_pos) + 7'(closed) == 7'(LinesPerBlock)) == place_block_end_q))
  else $error("pd_packer: lines of one clock cross a block end away from its sync record");

  ap_block_end_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    place_valid_q && place_block_end_q && !place_sync_q |-> total[FillWidth-1:0] == '0)
  else $error("pd_packer: block ends inside a line");

  for (genvar line = 1; line < LinesPerClock; line++) begin : g_line_checks
    ap_closed_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lines_o[line].valid |-> lines_o[line-1].valid)
    else $error("pd_packer: line %0d closed without the one before", line);
  end

  function automatic logic in_mask_prefix_ok(pd_rec_t [NumRecs-1:0] recs);
    for (int unsigned rec = 1; rec < NumRecs; rec++) begin
      if (recs[rec].valid && !recs[rec-1].valid) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic in_lengths_ok(pd_rec_t [NumRecs-1:0] recs);
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      if (recs[rec].valid && (recs[rec].len == '0 || recs[rec].len > LenWidth'(MaxRecBytes))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
`endif

endmodule
