module tb_buffer #(
  parameter int unsigned BufferKiB = 64
);

  import pd_pkg::*;

  function automatic pd_cfg_t buffer_cfg(int unsigned kib);
    pd_cfg_t cfg;
    cfg           = PdDefaultCfg;
    cfg.BufferKiB = kib;
    return cfg;
  endfunction

  localparam pd_cfg_t Cfg = buffer_cfg(BufferKiB);
  localparam int unsigned NumRecs = merge_out(Cfg.NumSubch);
  localparam int unsigned LinesPerClock = lines_per_clock(Cfg.NumSubch);
  localparam int unsigned NumLines = BufferKiB * 1024 / LineBytes;
  localparam int unsigned NumBlocks = NumLines / LinesPerBlock;
  localparam longint unsigned TsMask = (64'd1 << Cfg.TsWidth) - 1;
  localparam int unsigned SyncBytes = 24;
  localparam int unsigned ContextBytes = Cfg.HasCodec ? CodecCtxBytes * Cfg.NumSubch : 0;
  localparam int unsigned ChunkBytes = LinesPerClock * LineBytes;
  localparam longint unsigned WatchdogCycles = 200000;

  // clock and reset

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned phase_start = 0;

  always #5 clk = ~clk;

  // cycle watchdog, restarted by every capture
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - phase_start > WatchdogCycles) begin
      $fatal(1, "watchdog: capture phase still running after %0d clocks", WatchdogCycles);
    end
  end

  // design under test

  pd_rec_t  [      NumRecs-1:0] in_recs;
  logic                         in_valid;
  logic                         in_ready;
  pd_ctrl_t                     ctrl;
  logic     [             23:0] pretrig_depth;
  logic                         rd_req;
  logic     [             19:0] rd_line;
  logic                         rd_ack;
  logic     [            511:0] rd_data;
  pd_line_t [LinesPerClock-1:0] lines;
  pd_line_t                     open_line;
  logic     [             31:0] records;
  logic     [             31:0] records_kept;
  logic     [             31:0] block_seq;
  logic     [             31:0] kept_block_seq;
  logic     [              5:0] line_pos;
  logic                         block_start;
  logic     [             31:0] block_count;
  logic                         block_end;
  logic                         trigger;
  logic     [             31:0] trigger_count;
  logic     [              5:0] trigger_pos;
  logic                         capturing;
  logic                         trigger_settled;
  logic     [             31:0] limit_block;
  logic     [  BufferBanks-1:0] bank_write;
  logic     [  BufferBanks-1:0][LinesPerClock:0] bank_select;
  logic     [  BufferBanks-1:0][$clog2(Cfg.BufferKiB)-1:0] bank_addr;
  logic     [$clog2(Cfg.BufferKiB*1024/LineBytes)-1:0] fill_line;
  logic                         triggered;
  logic                         done;
  logic                         wrapped;
  logic                         frozen;
  logic     [             19:0] write_line;
  logic     [             19:0] oldest_line;
  logic     [             19:0] trig_line;
  logic     [             31:0] trig_count;
  logic                         trigger_event;
  logic                         done_event;
  logic                         intake;
  logic                         stop_passed;
  pd_itime_t                    now_itime;
  pd_itime_t                    bound_itime;
  logic                         stage_valid;
  logic     [             19:0] stage_line;
  logic                         stage_ready;
  logic                         stage_data_valid;
  logic     [            511:0] stage_data;

  pd_packer #(
    .Cfg(Cfg)
  ) u_packer (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .in_recs_i        (in_recs),
    .in_valid_i       (in_valid),
    .in_ready_o       (in_ready),
    .capturing_i      (capturing),
    .intake_i         (intake),
    .now_i            (now_itime),
    .in_bound_i       (bound_itime),
    .codec_i          (ctrl.codec),
    .trigger_settled_i(trigger_settled),
    .limit_block_i    (limit_block),
    .hold_i           (1'b0),
    .flush_i          (1'b0),
    .lines_o          (lines),
    .open_line_o      (open_line),
    .bank_write_o     (bank_write),
    .bank_select_o    (bank_select),
    .bank_addr_o      (bank_addr),
    .fill_line_o      (fill_line),
    .records_o        (records),
    .block_seq_o      (block_seq),
    .line_pos_o       (line_pos),
    .block_start_o    (block_start),
    .block_count_o    (block_count),
    .block_end_o      (block_end),
    .trigger_o        (trigger),
    .trigger_count_o  (trigger_count),
    .trigger_pos_o    (trigger_pos),
    .stop_passed_o    (stop_passed)
  );

  pd_trace_buffer #(
    .Cfg(Cfg)
  ) u_buffer (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .ctrl_i           (ctrl),
    .pretrig_depth_i  (pretrig_depth),
    .fifo_mode_i      (1'b0),
    .ring_blocks_i    (18'd0),
    .lines_i          (lines),
    .open_line_i      (open_line),
    .bank_write_i     (bank_write),
    .bank_select_i    (bank_select),
    .bank_addr_i      (bank_addr),
    .fill_line_i      (fill_line),
    .block_seq_i      (block_seq),
    .block_start_i    (block_start),
    .block_count_i    (block_count),
    .block_end_i      (block_end),
    .trigger_i        (trigger),
    .trigger_count_i  (trigger_count),
    .trigger_pos_i    (trigger_pos),
    .records_i        (records),
    .drain_hold_i     (1'b0),
    .hold_i           (1'b0),
    .stop_passed_i    (stop_passed),
    .start_o          (),
    .capturing_o      (capturing),
    .intake_o         (intake),
    .ending_o         (),
    .trigger_settled_o(trigger_settled),
    .limit_block_o    (limit_block),
    .rd_req_i         (rd_req),
    .rd_line_i        (rd_line),
    .rd_ack_o         (rd_ack),
    .rd_data_o        (rd_data),
    .triggered_o      (triggered),
    .done_o           (done),
    .wrapped_o        (wrapped),
    .frozen_o         (frozen),
    .open_dirty_o     (),
    .clamped_o        (),
    .write_line_o     (write_line),
    .oldest_line_o    (oldest_line),
    .trig_line_o      (trig_line),
    .trig_count_o     (trig_count),
    .records_kept_o   (records_kept),
    .block_seq_o      (kept_block_seq),
    .trigger_event_o  (trigger_event),
    .done_event_o     (done_event),
    .stage_valid_i    (stage_valid),
    .stage_line_i     (stage_line),
    .stage_ready_o    (stage_ready),
    .stage_data_valid_o(stage_data_valid),
    .stage_data_o     (stage_data)
  );

  // error count

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // expected trace and ring

  typedef enum int {
    EndNone,
    EndFull,
    EndFreeze,
    EndSoftware
  } end_e;

  localparam logic [7:0] SyncFlags = 8'((Cfg.NumSubch - 1) << 1) | 8'(Cfg.TsWidth > 48) << 4;

  class ring_model;
    bit              trigger_mode;
    int unsigned     depth;
    bit              codec;
    byte unsigned    bytes[$];
    int unsigned     fill;
    longint unsigned count;
    longint unsigned blocks;
    longint unsigned last_ts;
    logic [CodecCtxBytes*8-1:0] codec_state[MaxSubch];
    longint unsigned rec_block[$];
    longint unsigned rec_line[$];
    longint unsigned rec_end[$];
    longint unsigned rec_cycle[$];
    longint unsigned block_count[$];
    // ends of the records, paddings and sync records of the bundle being added
    longint unsigned cuts[$];
    longint          trigger_index;
    longint unsigned keep_block;
    end_e            ended;
    longint unsigned ended_at;
    bit              soft_cleared;

    function new(bit mode, int unsigned pretrig, bit codec_on);
      trigger_mode  = mode;
      depth         = pretrig;
      codec         = codec_on;
      fill          = 0;
      count         = 0;
      blocks        = 0;
      last_ts       = 0;
      trigger_index = -1;
      keep_block    = 0;
      ended         = EndNone;
      soft_cleared  = 1'b0;
      foreach (codec_state[subch]) codec_state[subch] = '0;
    endfunction

    // The end of capture is decided here alone: the first block that capture
    // may not open, or -1 while no end is due.
    function automatic longint block_limit();
      if (!trigger_mode) return NumBlocks;
      if (trigger_index < 0) return -1;
      return keep_block + NumBlocks;
    endfunction

    function automatic end_e limit_end();
      return trigger_mode ? EndFreeze : EndFull;
    endfunction

    function automatic bit running();
      return ended == EndNone && !soft_cleared;
    endfunction

    function automatic int unsigned sync_length();
      return SyncBytes + (codec ? ContextBytes : 0);
    endfunction

    function automatic void put(longint unsigned value, int unsigned length);
      for (int unsigned index = 0; index < length; index++) bytes.push_back(8'(value >> (8 * index)));
    endfunction

    function automatic void open_block();
      block_count.push_back(count);
      bytes.push_back(8'h11);
      bytes.push_back(SyncFlags | 8'(codec));
      put(sync_length() - SyncBytes, 2);
      put(blocks, 4);
      put(last_ts, 8);
      put(count, 8);
      if (codec) begin
        for (int unsigned subch = 0; subch < Cfg.NumSubch; subch++) begin
          for (int unsigned index = 0; index < CodecCtxBytes; index++) begin
            bytes.push_back(codec_state[subch][8*index+:8]);
          end
        end
      end
      blocks++;
      fill = sync_length();
    endfunction

    // one record packed, or the end of capture if it would open a block
    // past the limit
    function automatic void add(pd_rec_t rec, longint unsigned now);
      int unsigned length = rec.len;
      bit opens = fill == 0 || fill + length > BlockBytes;
      longint limit = block_limit();
      if (!running()) return;
      if (opens && limit >= 0 && blocks >= limit) begin
        ended    = limit_end();
        ended_at = now;
        return;
      end
      if (opens) begin
        while (fill != 0 && fill < BlockBytes) begin
          bytes.push_back(8'h00);
          fill++;
        end
        cuts.push_back(bytes.size());
        open_block();
        cuts.push_back(bytes.size());
      end
      rec_block.push_back(blocks - 1);
      rec_line.push_back(bytes.size() / LineBytes);
      rec_cycle.push_back(now);
      for (int unsigned index = 0; index < length; index++) bytes.push_back(rec.data[8*index+:8]);
      fill += length;
      rec_end.push_back(bytes.size());
      cuts.push_back(bytes.size());
      if (codec && rec.cls == CLS_COMMAND && rec.subch < Cfg.NumSubch) begin
        codec_state[rec.subch] = rec.data[CmdRecBytes*8+:CodecCtxBytes*8];
      end
      if (rec.cls == CLS_TRIGGER && rec.data[15:8] <= 8'd1 && trigger_index < 0) begin
        take_trigger();
      end
      count++;
      last_ts = rec.ts & TsMask;
      if (fill == BlockBytes) begin
        fill = 0;
        limit = block_limit();
        if (limit >= 0 && blocks >= limit) begin
          ended    = limit_end();
          ended_at = now;
        end
      end
    endfunction

    // Clocks that the packer takes for the bundle whose bytes start at
    // start: three lines a clock, each clock ending at the last record,
    // padding or sync record that ends within its three lines
    // (doc/design.rst, pd_packer). A block end costs no clock of its own.
    function automatic int unsigned chunk_clocks(longint unsigned start);
      longint unsigned at = start;
      int unsigned clocks = 0;
      int unsigned index = 0;
      while (index < cuts.size()) begin
        int unsigned first;
        longint unsigned reach;
        first = index;
        reach = at + ChunkBytes;
        clocks++;
        while (index < cuts.size() && cuts[index] <= reach) begin
          at = cuts[index];
          index++;
        end
        if (index == first) return '1;
      end
      return clocks;
    endfunction

    // The ring keeps the block of the record depth records before the
    // trigger, or the oldest block left if that record is gone.
    function automatic void take_trigger();
      longint unsigned trigger_block = blocks - 1;
      longint unsigned oldest = trigger_block >= NumBlocks ? trigger_block - NumBlocks + 1 : 0;
      trigger_index = count;
      keep_block    = oldest;
      if (count >= depth && rec_block[count-depth] > oldest) keep_block = rec_block[count-depth];
    endfunction

    // records kept once capture has ended; a software stop keeps those that
    // the packer had taken, which the count of the design tells
    function automatic longint unsigned kept(longint unsigned packed_count);
      return ended == EndSoftware ? packed_count : count;
    endfunction

    // first byte that capture did not write, the block tail being padding
    // after a stop or a freeze
    function automatic longint unsigned end_byte(longint unsigned records_kept);
      if (ended == EndFull || ended == EndFreeze) return longint'(block_limit()) * BlockBytes;
      return records_kept == 0 ? 0 : rec_end[records_kept-1];
    endfunction

    function automatic bit triggered(longint unsigned records_kept);
      return trigger_index >= 0 && trigger_index < records_kept;
    endfunction

    function automatic longint unsigned oldest_line();
      return (trigger_mode && trigger_index >= 0 ? keep_block : 0) * LinesPerBlock;
    endfunction

    // lines past the limit are never written
    function automatic bit writes(longint unsigned line);
      longint limit = block_limit();
      return !soft_cleared && (limit < 0 || line < longint'(limit) * LinesPerBlock);
    endfunction

    function automatic logic [511:0] line(longint unsigned index, longint unsigned written);
      logic [511:0] data = '0;
      for (int unsigned offset = 0; offset < LineBytes; offset++) begin
        longint unsigned position = index * LineBytes + offset;
        if (position < written && position < bytes.size()) data[8*offset+:8] = bytes[position];
      end
      return data;
    endfunction
  endclass

  ring_model model;

  // stimulus

  typedef enum int {
    ProfileMixed,
    ProfileFull,
    ProfileHeavy,
    ProfileTrickle
  } profile_e;

  typedef enum int {
    AimIndex,
    AimBlockEnd,
    AimDepthEdge,
    AimDepthStart
  } aim_e;

  profile_e profile;
  int unsigned valid_percent;

  // The trigger record goes at trigger_plan, or at the first record from
  // there on that lies near a block end (the freeze may be due at the next
  // block) or whose pre-trigger record is the last of its block (the freeze
  // point then depends on exactly which records precede the trigger).
  longint unsigned trigger_plan;
  longint unsigned second_trigger_plan;
  aim_e trigger_aim;
  bit trigger_in_bundle;
  longint unsigned stimulus_ts;
  pd_rec_t [NumRecs-1:0] bundle;
  logic bundle_valid;
  logic bundle_taken;
  bit stimulus_on;
  // which records of the bundle being made open a block
  bit bundle_opens[NumRecs];

  // Records of an earlier capture, stamped before the start, lead the first
  // bundles of a capture with +old_records. The time base stands at the
  // start while capture is off and stays there.
  bit old_mode = $test$plusargs("old_records");
  longint unsigned start_mark;
  longint unsigned old_ts;
  int unsigned old_left;
  int unsigned old_dropped;
  int unsigned mixed_taken;

  function automatic bit trigger_here(longint unsigned index, int unsigned fill);
    if (model.trigger_index >= 0 || trigger_in_bundle || index < trigger_plan) begin
      return index == second_trigger_plan;
    end
    unique case (trigger_aim)
      AimBlockEnd: return fill > BlockBytes - 160;
      AimDepthEdge: begin
        if (index < model.depth + 1 || index - model.depth + 1 >= model.count) begin
          return 1'b0;
        end
        return model.rec_block[index-model.depth+1] != model.rec_block[index-model.depth];
      end
      // the pre-trigger record opens a block, packed just before the trigger
      AimDepthStart: begin
        if (model.depth == 0 || index < model.depth + 1) begin
          return 1'b0;
        end
        if (index - model.depth < model.count) begin
          return model.rec_block[index-model.depth] != model.rec_block[index-model.depth-1];
        end
        return bundle_opens[index-model.depth-model.count];
      end
      default: return index == trigger_plan;
    endcase
  endfunction

  function automatic pd_rec_t make_record(longint unsigned index, int unsigned fill);
    pd_rec_t rec;
    int unsigned pick = $urandom_range(0, 99);
    int unsigned length;
    byte unsigned kind;
    rec = '0;
    for (int unsigned word = 0; word < MaxRecBytes / 4; word++) begin
      rec.data[32*word+:32] = $urandom();
    end
    rec.cls = CLS_COMMAND;
    unique case (profile)
      ProfileFull: begin
        length = RawRecBytes;
        kind   = 8'($urandom_range(1, 16)) | 8'($urandom_range(0, 7) << 5);
      end
      ProfileHeavy: begin
        length = (pick < 40) ? 32 : (pick < 70) ? 24 : 16;
        kind   = (length == 32) ? 8'h14 : (length == 24) ? 8'h13 : 8'h12;
      end
      ProfileTrickle: begin
        length = $urandom_range(1, 5);
        kind   = 8'($urandom_range(1, 255));
      end
      default: begin
        if (pick < 55) begin
          length = RawRecBytes;
          kind   = 8'($urandom_range(1, 16));
        end else if (pick < 75) begin
          length = $urandom_range(1, 16);
          kind   = 8'($urandom_range(1, 255));
        end else if (pick < 85) begin
          length = 16;
          kind   = 8'h12;
        end else if (pick < 92) begin
          length = 24;
          kind   = 8'h13;
        end else begin
          length = 32;
          kind   = 8'h14;
        end
      end
    endcase
    if (trigger_here(index, fill)) begin
      length            = 16;
      kind              = 8'h15;
      rec.cls           = CLS_TRIGGER;
      rec.data[15:8]    = 8'($urandom_range(0, 1));
      trigger_in_bundle = 1'b1;
    end else if (profile == ProfileMixed && $urandom_range(0, 99) == 0) begin
      // a record-only trigger record of the sequencer (source 2) must not trigger
      length         = 16;
      kind           = 8'h15;
      rec.cls        = CLS_TRIGGER;
      rec.data[15:8] = 8'd2;
    end
    rec.valid     = 1'b1;
    rec.len       = 6'(length);
    rec.data[7:0] = kind;
    stimulus_ts += $urandom_range(0, 3);
    rec.ts    = stimulus_ts;
    rec.itime = stimulus_ts;
    return rec;
  endfunction

  function automatic pd_rec_t make_old_record();
    pd_rec_t rec;
    rec = '0;
    for (int unsigned word = 0; word < MaxRecBytes / 4; word++) begin
      rec.data[32*word+:32] = $urandom();
    end
    rec.valid = 1'b1;
    if ($urandom_range(0, 3) == 0) begin
      // a trigger of the earlier capture must not trigger this one
      rec.cls        = CLS_TRIGGER;
      rec.len        = 6'd16;
      rec.data[7:0]  = 8'h15;
      rec.data[15:8] = 8'($urandom_range(0, 1));
    end else begin
      rec.cls       = CLS_COMMAND;
      rec.len       = 6'($urandom_range(1, RawRecBytes));
      rec.data[7:0] = 8'($urandom_range(1, 16));
    end
    old_ts += $urandom_range(0, 3);
    rec.ts    = old_ts;
    rec.itime = old_ts;
    return rec;
  endfunction

  function automatic void make_bundle();
    int unsigned count;
    int unsigned fill;
    int unsigned plan_fill;
    int unsigned old_here;
    unique case (profile)
      ProfileFull: count = NumRecs;
      ProfileHeavy: count = $urandom_range(6, NumRecs);
      ProfileTrickle: count = $urandom_range(1, 2);
      default: count = $urandom_range(1, NumRecs);
    endcase
    old_here = 0;
    if (old_left != 0) begin
      old_here = $urandom_range(1, NumRecs);
      if (old_here > old_left) old_here = old_left;
      old_left -= old_here;
      if (count > NumRecs - old_here) count = NumRecs - old_here;
    end
    bundle = '0;
    for (int unsigned rec = 0; rec < NumRecs; rec++) begin
      // stale contents behind the valid records must be ignored
      bundle[rec].data = {8{$urandom()}};
      bundle[rec].len  = 6'($urandom());
    end
    trigger_in_bundle = 1'b0;
    fill = model.fill;
    plan_fill = model.fill;
    for (int unsigned rec = 0; rec < old_here; rec++) begin
      bundle[rec] = make_old_record();
    end
    for (int unsigned rec = 0; rec < count; rec++) begin
      bundle[old_here+rec] = make_record(model.count + rec, fill);
      fill += bundle[old_here+rec].len;
      if (plan_fill != 0 && plan_fill + bundle[old_here+rec].len > BlockBytes) begin
        plan_fill = 0;
      end
      bundle_opens[rec] = plan_fill == 0;
      if (plan_fill == 0) begin
        plan_fill = model.sync_length();
      end
      plan_fill += bundle[old_here+rec].len;
      if (plan_fill == BlockBytes) begin
        plan_fill = 0;
      end
    end
  endfunction

  // a bundle offered stays until the packer takes it, as the merger holds it
  always @(negedge clk) begin
    if (!rst_n) begin
      bundle_valid <= 1'b0;
    end else if (!stimulus_on) begin
      if (bundle_taken) bundle_valid <= 1'b0;
    end else if (!bundle_valid || bundle_taken) begin
      if ($urandom_range(0, 99) < valid_percent) begin
        make_bundle();
        bundle_valid <= 1'b1;
      end else begin
        bundle_valid <= 1'b0;
      end
    end
  end

  // no record still to be offered lies below the start once the old ones are out
  always @(negedge clk) begin
    bound_itime <= (old_mode && old_left == 0) ? pd_itime_t'(start_mark) : '0;
  end

  assign in_valid = bundle_valid;
  assign in_recs  = bundle;

  // monitor

  longint unsigned closed_lines;
  longint unsigned line_writes;
  longint unsigned offered_clocks;
  longint unsigned accepted_clocks;
  longint unsigned stalled_clocks;
  bit stall_loose;
  int unsigned trigger_outputs;
  int unsigned trigger_events;
  int unsigned done_events;
  int unsigned block_starts_seen;
  logic [511:0] ring_image[longint unsigned];
  longint unsigned last_open_line;
  bit capturing_before;
  bit watch_end;
  bit strict_records = $test$plusargs("records_strict");
  bit settled;

  // clock check of the bundle last accepted, and the clocks that end a block
  // and start the next
  bit clock_check_on;
  bit clock_check_loose;
  bit clock_check_ends;
  longint unsigned clock_check_due;
  longint unsigned clock_check_cycle;
  int unsigned clock_check_need;
  int unsigned clock_checks;
  int unsigned clock_checks_ends;
  int unsigned crossings;
  bit settled_before;
  bit codec_always;

  // read checks
  bit read_waiting;
  longint unsigned read_cycle;
  bit read_conflict;
  bit read_loose;
  bit read_known;
  logic [511:0] read_expect;
  longint unsigned read_ring_line;
  bit read_compare;
  int unsigned reads_done;
  int unsigned read_conflicts;
  int unsigned read_defers;

  function automatic void check_open_line(logic [511:0] data, longint unsigned line);
    logic [511:0] expect_data = model.line(line, model.bytes.size());
    int last_nonzero = -1;
    for (int index = 0; index < LineBytes; index++) begin
      if (data[8*index+:8] != 8'h00) last_nonzero = index;
    end
    for (int index = 0; index <= last_nonzero; index++) begin
      if (data[8*index+:8] != expect_data[8*index+:8]) begin
        fail($sformatf("open line %0d byte %0d is %02x, expected %02x", line, index,
                       data[8*index+:8], expect_data[8*index+:8]));
        break;
      end
    end
    if (longint'(line * LineBytes) + longint'(last_nonzero) + 1 > longint'(model.bytes.size())) begin
      fail($sformatf("open line %0d holds bytes beyond the accepted records (%0d bytes accepted)\n  got    %h\n  expect %h",
                     line, model.bytes.size(), data, expect_data));
    end
  endfunction

  // a line of the packer, written to the ring unless the model says capture
  // has passed it
  function automatic bit ring_write(logic [511:0] data, longint unsigned line, bit closed);
    if (!model.writes(line)) return 1'b0;
    if (closed) begin
      if ((line + 1) * LineBytes > model.bytes.size() && model.running()) begin
        fail($sformatf("line %0d closed before its bytes were accepted", line));
      end else if (data != model.line(line, model.bytes.size())) begin
        fail($sformatf("line %0d differs from the reference\n  got    %h\n  expect %h", line, data,
                       model.line(line, model.bytes.size())));
      end
    end else begin
      check_open_line(data, line);
    end
    ring_image[line%NumLines] = data;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    logic [BufferBanks-1:0] banks_written;
    longint unsigned line_index;
    banks_written = '0;

    if (!rst_n) begin
      read_waiting = 1'b0;
      read_compare = 1'b0;
    end else begin
      // A bundle leaves the packer's loop within the clocks that its bytes
      // need, and one with records from before the start a clock later. A
      // trigger record holds the next block start until the freeze point is
      // settled, so a bundle packed while it may be open is not checked.
      if (clock_check_on && model.trigger_index >= 0 && !(trigger_settled && settled_before)) begin
        clock_check_loose = 1'b1;
      end
      if (clock_check_on && cycle == clock_check_due) begin
        clock_check_on = 1'b0;
        if (!clock_check_loose && capturing && model.running()) begin
          clock_checks++;
          clock_checks_ends += clock_check_ends;
          if (!in_ready) begin
            fail($sformatf("bundle accepted at clock %0d still held after %0d clocks, its bytes need %0d%s",
                           clock_check_cycle, cycle - clock_check_cycle, clock_check_need,
                           clock_check_ends ? " (a block end among them)" : ""));
          end
        end
      end

      // accepted records
      if (capturing) begin
        offered_clocks += in_valid;
        accepted_clocks += in_valid && in_ready;
      end
      // Stalls of the kept trace. A bundle held while the freeze point may
      // be open is not counted, in that clock or in the clocks it still takes.
      if (model.trigger_index >= 0 && !(trigger_settled && settled_before)) begin
        stall_loose = 1'b1;
      end else if (in_valid && in_ready) begin
        stall_loose = 1'b0;
      end
      if (capturing && model.running() && in_valid && !in_ready && !stall_loose) begin
        stalled_clocks++;
      end
      bundle_taken = in_valid && in_ready;
      if (in_valid && in_ready && capturing) begin
        bit has_old;
        bit has_new;
        longint unsigned start_byte;
        longint unsigned blocks_before;
        has_old = 1'b0;
        has_new = 1'b0;
        start_byte = model.bytes.size();
        blocks_before = model.blocks;
        model.cuts.delete();
        for (int unsigned rec = 0; rec < NumRecs; rec++) begin
          if (in_recs[rec].valid && old_mode && in_recs[rec].itime < start_mark) begin
            old_dropped++;
            has_old = 1'b1;
          end else if (in_recs[rec].valid) begin
            model.add(in_recs[rec], cycle);
            has_new = 1'b1;
          end
        end
        mixed_taken += has_old && has_new;
        if (has_new && model.running()) begin
          clock_check_on    = 1'b1;
          clock_check_cycle = cycle;
          clock_check_need  = model.chunk_clocks(start_byte) + 32'(has_old);
          clock_check_due   = cycle + clock_check_need;
          clock_check_ends  = blocks_before != 0 && model.blocks != blocks_before;
          clock_check_loose = model.trigger_index >= 0 && !(trigger_settled && settled_before);
        end
      end
      settled_before = trigger_settled;
      crossings += capturing && block_start && block_end;
      if (watch_end && !capturing && model.running()) begin
        fail($sformatf("capture ended after %0d records, with room for more", model.count));
        watch_end = 1'b0;
      end

      // closed lines and the open line; a clock that ends a block and starts
      // the next gives the new block, and its first line lies in the one before
      line_index = (longint'(block_seq) - longint'(block_start && block_end)) * LinesPerBlock + line_pos;
      if ((lines[0].valid || open_line.valid) && line_index != closed_lines &&
          model.writes(closed_lines)) begin
        fail($sformatf(
             "lines of block %0d line %0d, expected line %0d", block_seq, line_pos, closed_lines));
      end
      for (int unsigned line = 0; line < LinesPerClock; line++) begin
        if (lines[line].valid) begin
          if (ring_write(lines[line].data, closed_lines, 1'b1)) begin
            banks_written[closed_lines%BufferBanks] = 1'b1;
            line_writes++;
          end
          closed_lines++;
        end
      end
      if (open_line.valid && ring_write(open_line.data, closed_lines, 1'b0)) begin
        banks_written[closed_lines%BufferBanks] = 1'b1;
        last_open_line = closed_lines % NumLines;
      end

      // The count restarts one clock after capture does. Without
      // +records_strict the clocks between the end of capture and the fall of
      // capturing are not checked.
      if (capturing && capturing_before && (model.running() || strict_records) &&
          records_kept > model.count) begin
        fail($sformatf("%0d records packed, %0d accepted%s", records_kept, model.count,
                       model.running() ? "" :
                       $sformatf(", %0d clocks after the end of capture", cycle - model.ended_at)));
      end
      if (block_start && model.running()) begin
        block_starts_seen++;
        if (block_seq >= model.block_count.size() || block_count != 32'(model.block_count[block_seq])) begin
          fail($sformatf("block %0d starts at record %0d", block_seq, block_count));
        end
      end
      if (trigger) begin
        trigger_outputs++;
        if (model.trigger_index < 0 || trigger_count != 32'(model.trigger_index)) begin
          fail($sformatf("trigger at record %0d, expected %0d", trigger_count, model.trigger_index));
        end else if (longint'(block_seq) * LinesPerBlock + trigger_pos != model.rec_line[model.trigger_index]) begin
          fail($sformatf("trigger record placed in line %0d, expected %0d",
                         longint'(block_seq) * LinesPerBlock + trigger_pos,
                         model.rec_line[model.trigger_index]));
        end
      end
      capturing_before = capturing;
      trigger_events += trigger_event;
      done_events += done_event;

      // line copies: one clock, or two when the bank is written in the
      // request clock, the copy then holding the new data
      if (read_compare) begin
        read_compare = 1'b0;
        if (read_known && rd_data != read_expect) begin
          fail($sformatf("line %0d read back\n  got    %h\n  expect %h", read_ring_line, rd_data,
                         read_expect));
        end
      end
      if (read_waiting && read_conflict && cycle == read_cycle + 1 &&
          banks_written[read_ring_line%BufferBanks]) begin
        read_defers++;
      end
      if (rd_ack) begin
        if (!read_waiting) begin
          fail("line copy acknowledged without a request");
        end else if (read_loose ? cycle - read_cycle > 2 :
                     cycle - read_cycle != (read_conflict ? 2 : 1)) begin
          fail($sformatf("line %0d copied after %0d clocks, expected %0d (bank conflict %0d)",
                         read_ring_line, cycle - read_cycle, read_conflict ? 2 : 1, read_conflict));
        end
        read_waiting = 1'b0;
        read_compare = 1'b1;
        reads_done++;
      end else if (rd_req && !read_waiting) begin
        read_waiting   = 1'b1;
        read_cycle     = cycle;
        read_ring_line = rd_line % NumLines;
        read_conflict  = banks_written[read_ring_line%BufferBanks];
        // Writes after a software stop are not modelled clock by clock, so a
        // copy requested then is checked only for its latency.
        read_loose     = model.soft_cleared && !settled;
        read_known     = ring_image.exists(read_ring_line) && !read_loose;
        if (read_known) read_expect = ring_image[read_ring_line];
        read_conflicts += read_conflict && !read_loose;
      end
    end
  end

  // line reads, as the register block issues them

  bit reader_busy;
  bit background_reads;
  int unsigned background_percent;

  task automatic read_line(longint unsigned line);
    reader_busy = 1'b1;
    @(negedge clk);
    rd_req  = 1'b1;
    rd_line = 20'(line);
    do begin
      @(posedge clk);
    end while (!rd_ack && rst_n);
    @(negedge clk);
    rd_req      = 1'b0;
    reader_busy = 1'b0;
  endtask

  initial begin
    rd_req = 1'b0;
    rd_line = '0;
    reader_busy = 1'b0;
    forever begin
      @(negedge clk);
      if (background_reads && rst_n && $urandom_range(0, 99) < background_percent) begin
        int unsigned pick;
        pick = $urandom_range(0, 99);
        if (pick < 35) begin
          read_line(last_open_line);
        end else if (pick < 55) begin
          read_line((last_open_line + BufferBanks) % NumLines);
        end else begin
          read_line($urandom_range(0, NumLines - 1));
        end
      end
    end
  end

  // Staged-line reads as the AXI drain makes them, with +stage_reads. Each
  // request held until ready is taken returns its line once, in request
  // order. Only lines that the packer will not write for a while are asked
  // for, so the line must equal the one written.
  int unsigned stage_percent;
  int unsigned stage_requests;
  int unsigned stage_answers;
  int unsigned stage_compared;
  longint unsigned stage_asked[$];
  longint unsigned stage_cycle[$];

  initial begin
    if (!$value$plusargs("stage_reads=%d", stage_percent)) stage_percent = 0;
    stage_valid    = 1'b0;
    stage_line     = '0;
    stage_requests = 0;
    stage_answers  = 0;
    stage_compared = 0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else if (stage_percent != 0 && !(stage_valid && !stage_ready)) begin
      stage_valid <= 1'b0;
      if (closed_lines >= 16 && $urandom_range(0, 99) < stage_percent) begin
        longint unsigned back;
        longint unsigned span;
        span = closed_lines < NumLines ? closed_lines - 8 : NumLines - 16;
        back = 8 + $urandom_range(0, 32'(span - 1));
        stage_valid <= 1'b1;
        stage_line  <= 20'((closed_lines - back) % NumLines);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_asked.delete();
      stage_cycle.delete();
    end else begin
      if (stage_data_valid) begin
        if (stage_asked.size() == 0) begin
          fail("staged line returned with no request");
        end else begin
          longint unsigned line;
          line = stage_asked.pop_front();
          void'(stage_cycle.pop_front());
          stage_answers++;
          if (ring_image.exists(line)) stage_compared++;
          if (ring_image.exists(line) && stage_data != ring_image[line]) begin
            fail($sformatf("staged line %0d\n  got    %h\n  expect %h", line, stage_data,
                           ring_image[line]));
          end
        end
      end
      if (stage_valid && stage_ready) begin
        stage_asked.push_back(longint'(stage_line));
        stage_cycle.push_back(cycle);
        stage_requests++;
      end
      if (stage_cycle.size() != 0 && cycle - stage_cycle[0] > 64) begin
        fail($sformatf("staged line %0d not returned 64 clocks after its request",
                       stage_asked[0]));
        void'(stage_asked.pop_front());
        void'(stage_cycle.pop_front());
      end
    end
  end

  // capture scenarios

  task automatic start_capture(bit mode, int unsigned pretrig, profile_e stimulus,
                               bit immediate = 1'b0);
    bit codec_on = codec_always || $urandom_range(0, 1);
    if (!immediate) begin
      @(negedge clk);
      ctrl.capture = 1'b0;
      @(negedge clk);
    end
    phase_start       = cycle;
    model             = new(mode, pretrig, codec_on);
    settled           = 1'b0;
    profile           = stimulus;
    closed_lines      = 0;
    line_writes       = 0;
    offered_clocks    = 0;
    accepted_clocks   = 0;
    stalled_clocks    = 0;
    stall_loose       = 1'b0;
    trigger_outputs   = 0;
    trigger_events    = 0;
    done_events       = 0;
    block_starts_seen = 0;
    clock_check_on    = 1'b0;
    pretrig_depth     = 24'(pretrig);
    if (old_mode) begin
      while (capturing) @(negedge clk);
      start_mark  = stimulus_ts + 1000;
      old_ts      = stimulus_ts;
      stimulus_ts = start_mark + 64;
      old_left    = $urandom_range(1, 3 * NumRecs);
      now_itime   = start_mark;
      bound_itime = '0;
      repeat (3) @(negedge clk);
    end
    ctrl.mode         = mode;
    ctrl.codec        = codec_on;
    ctrl.capture      = 1'b1;
    stimulus_on       = 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (!capturing) fail("capture did not start");
    watch_end = 1'b1;
  endtask

  // Capture goes on through the drain after the clear, so the model keeps
  // taking records until capturing falls.
  task automatic stop_by_software();
    @(negedge clk);
    ctrl.capture = 1'b0;
    fork
      begin
        @(posedge clk);
        while (capturing) @(posedge clk);
        model.soft_cleared = 1'b1;
        if (model.ended == EndNone) model.ended = EndSoftware;
      end
    join_none
  endtask

  task automatic wait_capture_end();
    while (capturing) @(posedge clk);
    watch_end        = 1'b0;
    stimulus_on      = 1'b0;
    background_reads = 1'b0;
    repeat (8) @(posedge clk);
    while (reader_busy) @(posedge clk);
    settled = 1'b1;
  endtask

  // every line of the buffer; lines past the end keep what was there
  task automatic check_buffer(longint unsigned end_byte, string name);
    longint unsigned lines_written = (end_byte + LineBytes - 1) / LineBytes;
    int unsigned mismatches = 0;
    for (longint unsigned ring = 0; ring < NumLines; ring++) begin
      if (lines_written > ring) begin
        longint unsigned absolute = ring + ((lines_written - 1 - ring) / NumLines) * NumLines;
        ring_image[ring] = model.line(absolute, end_byte);
      end
    end
    for (longint unsigned ring = 0; ring < NumLines; ring++) begin
      read_line(ring);
      @(posedge clk);
      if (ring_image.exists(ring) && rd_data != ring_image[ring] && mismatches < 4) begin
        mismatches++;
        fail($sformatf("%s: buffer line %0d\n  got    %h\n  expect %h", name, ring, rd_data,
                       ring_image[ring]));
      end
      if (mismatches >= 4) ring_image[ring] = rd_data;
    end
  endtask

  // state once capture has ended, and the buffer's contents
  task automatic check_end(string name, end_e expect_end);
    longint unsigned kept;
    longint unsigned end_byte;
    longint unsigned last_block;
    bit expect_trigger;
    if (model.ended != expect_end) begin
      fail($sformatf("%s: capture ended as %s, expected %s", name, model.ended.name(),
                     expect_end.name()));
    end
    if (model.ended == EndSoftware && records_kept > model.count) begin
      fail($sformatf("%s: %0d records kept, %0d accepted", name, records_kept, model.count));
    end
    kept           = model.kept(records_kept);
    end_byte       = model.end_byte(kept);
    last_block     = kept == 0 ? 0 : model.rec_block[kept-1];
    expect_trigger = model.triggered(kept);
    if (!done) fail($sformatf("%s: done not set", name));
    if (capturing) fail($sformatf("%s: still capturing", name));
    if (records_kept != 32'(kept)) fail($sformatf("%s: %0d records, expected %0d", name, records_kept, kept));
    if (kept_block_seq != 32'(last_block)) begin
      fail($sformatf("%s: block %0d, expected %0d", name, kept_block_seq, last_block));
    end
    if (triggered != expect_trigger) fail($sformatf("%s: triggered %0d", name, triggered));
    if (frozen != (model.ended == EndFreeze)) fail($sformatf("%s: frozen %0d", name, frozen));
    if (wrapped != (model.blocks > NumBlocks)) begin
      fail($sformatf("%s: wrapped %0d after %0d blocks", name, wrapped, model.blocks));
    end
    if (write_line != 20'(((end_byte + LineBytes - 1) / LineBytes) % NumLines)) begin
      fail($sformatf("%s: write line %0d, expected %0d", name, write_line,
                     ((end_byte + LineBytes - 1) / LineBytes) % NumLines));
    end
    if (oldest_line != 20'(model.oldest_line() % NumLines)) begin
      fail($sformatf("%s: oldest line %0d, expected %0d", name, oldest_line,
                     model.oldest_line() % NumLines));
    end
    if (expect_trigger) begin
      if (trig_count != 32'(model.trigger_index)) begin
        fail($sformatf("%s: trigger count %0d, expected %0d", name, trig_count,
                       model.trigger_index));
      end
      if (trig_line != 20'(model.rec_line[model.trigger_index] % NumLines)) begin
        fail($sformatf("%s: trigger line %0d, expected %0d", name, trig_line,
                       model.rec_line[model.trigger_index] % NumLines));
      end
    end
    if (trigger_events != 32'(expect_trigger)) begin
      fail($sformatf("%s: %0d trigger events", name, trigger_events));
    end
    if (done_events != 32'(model.ended != EndSoftware)) begin
      fail($sformatf("%s: %0d done events", name, done_events));
    end
    check_buffer(end_byte, name);
  endtask

  // stop mode: the ring fills once
  task automatic run_stop(profile_e stimulus, bit reads);
    string name = $sformatf("stop/%s", stimulus.name());
    trigger_aim         = AimIndex;
    trigger_plan        = $urandom_range(100, NumBlocks * 300);
    second_trigger_plan = trigger_plan + $urandom_range(1, 40);
    background_reads    = reads;
    start_capture(1'b0, 0, stimulus);
    wait_capture_end();
    check_end(name, EndFull);
    $display("%s: %0d records, %0d lines, bundles accepted in %0d of %0d offered clocks (%0.3f)",
             name, records_kept, line_writes, accepted_clocks, offered_clocks,
             real'(accepted_clocks) / real'(offered_clocks));
  endtask

  // trigger mode: wrap, then freeze behind the pre-trigger records
  task automatic run_trigger(int unsigned pretrig, longint unsigned trigger_at, profile_e stimulus,
                             bit reads, aim_e aim = AimIndex);
    string name = $sformatf("trigger/%0d/%0d/%s", pretrig, trigger_at, aim.name());
    longint index;
    trigger_aim         = aim;
    trigger_plan        = trigger_at;
    second_trigger_plan = trigger_at + $urandom_range(1, 200);
    background_reads    = reads;
    start_capture(1'b1, pretrig, stimulus);
    wait_capture_end();
    index = model.trigger_index;
    if (index < 0) begin
      fail($sformatf("%s: no trigger record was accepted", name));
      return;
    end
    check_end(name, EndFreeze);
    if (trigger_outputs != 1) fail($sformatf("%s: %0d trigger outputs", name, trigger_outputs));
    // the pre-trigger record is the last of its block
    if (aim == AimDepthEdge && model.rec_block[index-pretrig] == model.rec_block[index-pretrig+1]) begin
      fail($sformatf("%s: record %0d does not end a block", name, index - pretrig));
    end
    // the pre-trigger record opens its block, accepted just before the trigger
    if (aim == AimDepthStart) begin
      if (index <= pretrig || pretrig == 0) begin
        fail($sformatf("%s: trigger record %0d has no pre-trigger record", name, index));
      end else if (model.rec_block[index-pretrig] == model.rec_block[index-pretrig-1]) begin
        fail($sformatf("%s: record %0d does not open a block", name, index - pretrig));
      end else if (model.rec_cycle[index] - model.rec_cycle[index-pretrig] > 4) begin
        fail($sformatf("%s: trigger accepted %0d clocks after record %0d", name,
                       model.rec_cycle[index] - model.rec_cycle[index-pretrig], index - pretrig));
      end
    end
    $display("%s: trigger record %0d in block %0d, kept from block %0d, froze before block %0d",
             name, index, model.rec_block[index], model.keep_block, model.block_limit());
  endtask

  // software stop part way through
  task automatic run_soft_stop(profile_e stimulus, longint unsigned clocks, bit reads,
                               int unsigned read_percent);
    string name = $sformatf("soft/%s/%0d", stimulus.name(), clocks);
    trigger_plan        = '1;
    second_trigger_plan = '1;
    background_reads    = reads;
    background_percent  = read_percent;
    start_capture(1'b0, 0, stimulus);
    repeat (clocks) @(posedge clk);
    stop_by_software();
    wait_capture_end();
    check_end(name, EndSoftware);
    $display("%s: %0d records, %0d reads, %0d with a bank conflict, %0d writes deferred", name,
             records, reads_done, read_conflicts, read_defers);
  endtask

  // reset in mid-capture, then a capture started in the first clock after it
  task automatic run_reset(profile_e stimulus);
    string name = $sformatf("reset/%s", stimulus.name());
    trigger_plan        = '1;
    second_trigger_plan = '1;
    background_reads    = 1'b0;
    start_capture(1'b0, 0, stimulus);
    repeat ($urandom_range(50, 400)) @(posedge clk);
    #2;
    watch_end   = 1'b0;
    rst_n       = 1'b0;
    stimulus_on = 1'b0;
    #1;
    if (capturing || done || in_ready || trigger_settled || rd_ack) begin
      fail($sformatf(
           "%s: in reset: capturing %0d done %0d ready %0d", name, capturing, done, in_ready));
    end
    repeat (3) @(negedge clk);
    ctrl  = '0;
    rst_n = 1'b1;
    start_capture(1'b0, 0, stimulus, 1'b1);
    wait_capture_end();
    check_end(name, EndFull);
    $display("%s: capture after reset filled the buffer with %0d records", name, records);
  endtask

  // test sequence

  initial begin
    string scenario;
    in_recs_init();
    ctrl                = '0;
    pretrig_depth       = '0;
    stimulus_on         = 1'b0;
    watch_end           = 1'b0;
    settled             = 1'b0;
    background_reads    = 1'b0;
    background_percent  = 20;
    reads_done          = 0;
    read_conflicts      = 0;
    read_defers         = 0;
    last_open_line      = 0;
    profile             = ProfileMixed;
    valid_percent       = 80;
    stimulus_ts         = 64'hFFFF_FFF0_0000 + $urandom();
    now_itime           = '0;
    bound_itime         = '0;
    start_mark          = 0;
    old_left            = 0;
    old_dropped         = 0;
    mixed_taken         = 0;
    trigger_plan        = '1;
    second_trigger_plan = '1;
    trigger_aim         = AimIndex;
    trigger_in_bundle   = 1'b0;
    clock_check_on      = 1'b0;
    clock_checks        = 0;
    clock_checks_ends   = 0;
    crossings           = 0;
    settled_before      = 1'b0;
    codec_always        = 1'b0;
    model = new(1'b0, 0, 1'b0);
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "mixed";
    end
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    case (scenario)
      "stop": begin
        valid_percent = 85;
        run_stop(ProfileMixed, 1'b1);
        run_stop(ProfileHeavy, 1'b0);
      end
      "full": begin
        valid_percent = 100;
        run_stop(ProfileFull, 1'b0);
        // With the codec off, a bundle of twelve raw records (144 bytes) fits
        // a clock also where a block ends, with its padding and the 24-byte
        // sync record. With the codec on, the 56-byte sync record leaves 136
        // bytes of the chunk, so a block start may take a second clock.
        $display("full rate: codec %0d, %0d stalled clocks in %0d blocks", model.codec, stalled_clocks,
                 block_starts_seen);
        if (stalled_clocks > (model.codec ? block_starts_seen : 0)) begin
          fail($sformatf("full rate: %0d stalled clocks in %0d blocks with the codec %s, over %s",
                         stalled_clocks, block_starts_seen, model.codec ? "on" : "off",
                         model.codec ? "one a block" : "none"));
        end
      end
      "trigger": begin
        valid_percent = 85;
        run_trigger(0, $urandom_range(10, 200), ProfileMixed, 1'b1);
        run_trigger($urandom_range(1, 30), $urandom_range(NumBlocks * 250, NumBlocks * 600),
                    ProfileMixed, 1'b0);
        run_trigger($urandom_range(NumBlocks * 100, NumBlocks * 250), $urandom_range(
                    NumBlocks * 400, NumBlocks * 900), ProfileMixed, 1'b1);
        run_trigger(NumBlocks * 2000, $urandom_range(NumBlocks * 400, NumBlocks * 900),
                    ProfileHeavy, 1'b0);
        run_trigger($urandom_range(200, 2000), $urandom_range(50, 300), ProfileFull, 1'b0);
        repeat (4) begin
          run_trigger(NumBlocks * 2000, $urandom_range(NumBlocks * 400, NumBlocks * 600),
                      ProfileMixed, 1'b0, AimBlockEnd);
          run_trigger($urandom_range(20, 400), $urandom_range(NumBlocks * 100, NumBlocks * 600),
                      ProfileFull, 1'b0, AimDepthEdge);
          run_trigger($urandom_range(20, 400), $urandom_range(NumBlocks * 100, NumBlocks * 600),
                      ProfileMixed, 1'b0, AimDepthEdge);
        end
      end
      "settle": begin
        valid_percent = 100;
        repeat (6) begin
          run_trigger($urandom_range(1, NumRecs - 1), $urandom_range(NumBlocks * 100, NumBlocks * 600),
                      ProfileFull, 1'b0, AimDepthStart);
          run_trigger($urandom_range(1, NumRecs / 2 - 1), $urandom_range(NumBlocks * 100, NumBlocks * 600),
                      ProfileHeavy, 1'b0, AimDepthStart);
          run_trigger($urandom_range(1, NumRecs / 2), $urandom_range(NumBlocks * 100, NumBlocks * 600),
                      ProfileMixed, 1'b0, AimDepthStart);
        end
      end
      "edge": begin
        // With the codec on, a block of full bundles holds 336 raw records
        // behind its 56-byte sync record, exactly 28 bundles, so the last
        // record of every block ends a bundle. A pre-trigger depth that is a
        // multiple of the bundle then puts the trigger on a bundle's last
        // record.
        codec_always  = 1'b1;
        valid_percent = 85;
        repeat (4) begin
          run_trigger(NumRecs * $urandom_range(2, 33), $urandom_range(NumBlocks * 100, NumBlocks * 600),
                      ProfileFull, 1'b0, AimDepthEdge);
        end
      end
      "cross": begin
        // Sparse bundles of mixed lengths end a block every few hundred
        // clocks, mostly inside a bundle, with the codec context in every
        // sync record. Triggers fall near block ends and on the edge of the
        // pre-trigger depth, and every capture ends at its last block.
        codec_always  = 1'b1;
        valid_percent = 15;
        run_stop(ProfileMixed, 1'b0);
        run_stop(ProfileHeavy, 1'b0);
        repeat (3) begin
          run_trigger(NumBlocks * 2000, $urandom_range(NumBlocks * 40, NumBlocks * 200),
                      ProfileMixed, 1'b0, AimBlockEnd);
          run_trigger($urandom_range(20, 400), $urandom_range(NumBlocks * 40, NumBlocks * 200),
                      ProfileMixed, 1'b0, AimDepthEdge);
          run_trigger(NumBlocks * 2000, $urandom_range(NumBlocks * 40, NumBlocks * 200),
                      ProfileHeavy, 1'b0, AimBlockEnd);
        end
        $display("cross: %0d clocks ended a block and started the next, %0d bundles checked for their clocks, %0d of them with a block end",
                 crossings, clock_checks, clock_checks_ends);
        if (crossings < 100 || clock_checks_ends < 100) begin
          fail($sformatf("cross: %0d clocks across a block end and %0d checked bundles with one, expected 100 of each",
                         crossings, clock_checks_ends));
        end
      end
      "soft": begin
        valid_percent = 60;
        repeat (6) begin
          run_soft_stop(ProfileMixed, $urandom_range(20, 900), 1'b1, 25);
          run_soft_stop(ProfileHeavy, $urandom_range(100, 350), 1'b1, 25);
        end
        run_soft_stop(ProfileMixed, 3, 1'b0, 0);
      end
      "trickle": begin
        valid_percent = 70;
        run_soft_stop(ProfileTrickle, 3000, 1'b1, 60);
        if (read_conflicts == 0 || read_defers == 0) begin
          fail($sformatf(
               "trickle: %0d bank conflicts and %0d deferred writes, expected both",
               read_conflicts,
               read_defers
               ));
        end
      end
      "old": begin
        if (!old_mode) fail("scenario old needs +old_records");
        valid_percent = 85;
        run_trigger(0, $urandom_range(0, 2), ProfileMixed, 1'b0);
        run_stop(ProfileMixed, 1'b1);
        run_trigger($urandom_range(1, 30), $urandom_range(0, 2), ProfileHeavy, 1'b0);
        run_soft_stop(ProfileMixed, $urandom_range(20, 300), 1'b1, 25);
        run_trigger($urandom_range(1, 30), $urandom_range(10, 200), ProfileFull, 1'b0);
        $display("old: %0d records of earlier captures dropped, %0d bundles of old and new records",
                 old_dropped, mixed_taken);
        if (old_dropped == 0 || mixed_taken == 0) begin
          fail("old: no records of an earlier capture, or none beside new ones in a bundle");
        end
      end
      "reset": begin
        valid_percent = 90;
        run_reset(ProfileMixed);
        run_reset(ProfileFull);
        run_trigger($urandom_range(0, 500), $urandom_range(100, 3000), ProfileMixed, 1'b0);
      end
      default: begin
        fail($sformatf("unknown scenario %s", scenario));
      end
    endcase

    if (stage_percent != 0) begin
      $display("%0d staged lines requested, %0d returned, %0d compared", stage_requests,
               stage_answers, stage_compared);
      if (stage_compared == 0) fail("no staged line was compared");
    end
    if (errors != 0) begin
      $fatal(1, "%s: %0d errors", scenario, errors);
    end
    $display("PASS %s after %0d clocks", scenario, cycle);
    $finish;
  end

  function automatic void in_recs_init();
    bundle       = '0;
    bundle_valid = 1'b0;
    bundle_taken = 1'b0;
  endfunction

endmodule
