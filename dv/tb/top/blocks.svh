  // Block ends in every capture mode. Raw traffic planned before a capture fixes the place of every record, so
  // that a trigger record, a pre-trigger record, a time load or a line pad can be put at a block's end.

  localparam int BlockBytes = 4096;
  localparam int SyncBytes = 24;
  localparam int RawBytes = 12;
  localparam int PlanLead = 8;
  localparam int KindNames = 8;
  // the ACT rules of top_boundary_stop, whose violations leave room for the other records
  localparam logic [31:0] BlocksRules = (32'h1F << 15) | (32'h1 << 24) | (32'h1 << 28);

  typedef bit [63:0][31:0] byte_clocks_t;

  typedef struct {
    int offset;
    int length;
    int kind;
  } blk_record_t;

  typedef struct {
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned a;
    longint unsigned b;
  } blk_decoded_t;

  // the clock after which each line closed, and for each byte the clock after which it first read non-zero,
  // plus one, zero while it has not
  bit blk_watch;
  longint unsigned blk_lines;
  longint unsigned blk_close [longint unsigned];
  byte_clocks_t blk_clock [longint unsigned];
  longint unsigned blk_last_pack;
  longint unsigned blk_last_burst;
  bit blk_aw_valid_q;

  // block ends over every capture of the test
  longint unsigned blk_ends;
  longint unsigned blk_waiting;
  longint unsigned blk_inside;
  longint unsigned blk_exact;
  longint unsigned blk_sync_lag [3];
  longint unsigned blk_last_kind [KindNames];
  longint unsigned blk_next_kind [KindNames];
  longint unsigned blk_last_size [33];
  longint unsigned blk_next_size [33];
  longint unsigned blk_context_blocks;
  longint unsigned blk_context_full;

  function automatic string blocks_kind_name(int kind);
    case (kind)
      0: return "command";
      1: return "gap";
      2: return "time-load";
      3: return "violation";
      4: return "trigger";
      5: return "hot-row";
      6: return "top-k";
      default: return "unknown";
    endcase
  endfunction

  function automatic void blocks_mark(longint unsigned line, line_t data);
    byte_clocks_t clocks;
    clocks = blk_clock.exists(line) ? blk_clock[line] : '0;
    for (int k = 0; k < 64; k++) begin
      if (clocks[k] == 0 && data[8*k+:8] != 8'h00) clocks[k] = 32'(cycle + 1);
    end
    blk_clock[line] = clocks;
  endfunction

  always @(posedge clk) begin
    if (rst_ni && blk_watch) begin
      if (monitor_on) begin
        for (int i = 0; i < LinesPerClock; i++) begin
          if (dut.packer_lines[i].valid) begin
            blocks_mark(blk_lines, dut.packer_lines[i].data);
            blk_close[blk_lines] = cycle;
            blk_lines++;
            blk_last_pack = cycle;
          end
        end
        if (dut.packer_open_line.valid) begin
          blocks_mark(blk_lines, dut.packer_open_line.data);
          blk_last_pack = cycle;
        end
      end
      if (axi_req.aw_valid && !blk_aw_valid_q) blk_last_burst = cycle;
      blk_aw_valid_q = axi_req.aw_valid;
    end
  end

  // called before the capture starts, so that the watch and the monitor count the same lines
  task automatic blocks_watch_begin();
    check(!monitor_on, "the block watch restarted with the monitor on");
    blk_watch = 1'b1;
    blk_lines = 0;
    blk_close.delete();
    blk_clock.delete();
    blk_last_pack = 0;
    blk_last_burst = 0;
  endtask

  // stream access over the packer's lines
  function automatic bit [7:0] blocks_byte(longint unsigned block, int offset);
    longint unsigned line;
    line_t data;
    line = block * LinesPerBlock + longint'(offset / 64);
    if (offset >= BlockBytes || !shadow.exists(line)) return 8'h00;
    data = shadow[line];
    return data[8*(offset%64)+:8];
  endfunction

  function automatic longint unsigned blocks_field(longint unsigned block, int offset, int bytes);
    longint unsigned value;
    value = 0;
    for (int k = bytes - 1; k >= 0; k--) value = (value << 8) | longint'(blocks_byte(block, offset + k));
    return value;
  endfunction

  function automatic bit blocks_whole(longint unsigned block);
    for (int l = 0; l < LinesPerBlock; l++) begin
      if (!shadow.exists(block * LinesPerBlock + longint'(l))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // the clock in which the byte was packed, or -1
  function automatic longint blocks_packed(longint unsigned block, int offset);
    longint unsigned line;
    byte_clocks_t clocks;
    line = block * LinesPerBlock + longint'(offset / 64);
    if (!blk_clock.exists(line)) return -1;
    clocks = blk_clock[line];
    return longint'(clocks[offset%64]) - 1;
  endfunction

  // length of the record at offset by the trace format, zero for a first byte of no record
  function automatic int blocks_length(longint unsigned block, int offset, output int kind);
    bit [7:0] first;
    first = blocks_byte(block, offset);
    kind = KindNames - 1;
    if (codec_on && first[7:5] != 3'd0) begin
      int body;
      int time_bytes;
      int row;
      kind = 0;
      case (first[7:5])
        3'd1: body = 0;
        3'd2: body = 3;
        3'd3, 3'd5: body = 2;
        3'd4: body = 4;
        default: body = 5;
      endcase
      case (first[4:3])
        2'd0: time_bytes = 0;
        2'd1: time_bytes = 1;
        2'd2: time_bytes = 2;
        default: time_bytes = 6;
      endcase
      row = (first[7:5] == 3'd2 && blocks_byte(block, offset + 3) >> 6 == 8'd1) ? 3 : 0;
      return 1 + body + row + time_bytes;
    end
    if (!codec_on && ((first[4:0] >= 5'd1 && first[4:0] <= 5'd16) || first[4:0] == 5'd31)) begin
      kind = 0;
      return RawBytes;
    end
    case (first)
      8'h12: begin
        kind = 1;
        return 16;
      end
      8'h13: begin
        kind = 2;
        return 24;
      end
      8'h14: begin
        kind = 3;
        return 32;
      end
      8'h15: begin
        kind = 4;
        return 16;
      end
      8'h16: begin
        kind = 5;
        return 16;
      end
      8'h17: begin
        kind = 6;
        return 24;
      end
      default: return 0;
    endcase
  endfunction

  function automatic int blocks_context_bytes(longint unsigned block);
    return int'(blocks_field(block, 2, 2));
  endfunction

  // records of a block, up to limit bytes of it; padding inside a block is skipped, as a line pad leaves it
  function automatic void blocks_parse(input longint unsigned block, input int limit, output blk_record_t records[$]);
    int offset;
    records.delete();
    offset = SyncBytes + blocks_context_bytes(block);
    while (offset < limit) begin
      blk_record_t rec;
      if (blocks_byte(block, offset) == 8'h00) begin
        offset++;
        continue;
      end
      rec.offset = offset;
      rec.length = blocks_length(block, offset, rec.kind);
      if (rec.length == 0 || offset + rec.length > BlockBytes) begin
        check(1'b0, $sformatf("block %0d: byte 0x%02h at offset %0d starts no record that fits the block", block,
                              blocks_byte(block, offset), offset));
        break;
      end
      records.push_back(rec);
      offset += rec.length;
    end
  endfunction

  // Each block end of the capture: the clock in which the block's last line closed, the clocks in which its
  // last record and the next block's sync record and first record were packed, and the kind and size of both
  // records. An end is inside a clock when the ending block's last record was packed in the clock of the end
  // and the next block's first record by the clock after it.
  task automatic blocks_scan(input string what);
    longint unsigned lines;
    longint unsigned ends;
    longint unsigned waiting;
    longint unsigned split;
    lines = monitor_lines + (open_pending ? 1 : 0);
    check(blk_lines == monitor_lines, $sformatf("%s: the block watch counted %0d closed lines, the monitor %0d", what,
                                                blk_lines, monitor_lines));
    ends = 0;
    waiting = 0;
    split = 0;
    for (longint unsigned block = 0; (block + 1) * LinesPerBlock < lines; block++) begin
      blk_record_t here [$];
      blk_record_t last;
      longint unsigned last_line;
      longint end_clock;
      longint last_clock;
      longint sync_clock;
      longint next_clock;
      int next_offset;
      int next_kind;
      int next_length;
      if (!blocks_whole(block) || !blk_close.exists(block * LinesPerBlock + LinesPerBlock - 1)) continue;
      check(blocks_byte(block + 1, 0) == 8'h11 && blocks_field(block + 1, 4, 4) == block + 1,
            $sformatf("%s: line %0d does not start with the sync record of block %0d", what,
                      (block + 1) * LinesPerBlock, block + 1));
      blocks_parse(block, BlockBytes, here);
      check(blocks_field(block + 1, 16, 8) - blocks_field(block, 16, 8) == here.size(),
            $sformatf("%s: block %0d holds %0d records, its sync and the next count %0d", what, block, here.size(),
                      blocks_field(block + 1, 16, 8) - blocks_field(block, 16, 8)));
      if (here.size() == 0) continue;
      last = here[here.size()-1];
      last_line = block * LinesPerBlock + LinesPerBlock - 1;
      end_clock = longint'(blk_close[last_line]);
      last_clock = blocks_packed(block, last.offset);
      sync_clock = blocks_packed(block + 1, 0);
      next_offset = SyncBytes + blocks_context_bytes(block + 1);
      next_length = blocks_length(block + 1, next_offset, next_kind);
      next_clock = (next_length > 0) ? blocks_packed(block + 1, next_offset) : -1;
      ends++;
      if ($test$plusargs("blocks_verbose")) begin
        $display("block %0d: ends in clock %0d, last record %s of %0d bytes at %0d packed in clock %0d, sync of the next in clock %0d, its first record %0d bytes packed in clock %0d",
                 block, end_clock, blocks_kind_name(last.kind), last.length, last.offset, last_clock, sync_clock,
                 next_length, next_clock);
      end
      check(sync_clock >= end_clock, $sformatf("%s: sync record of block %0d packed in clock %0d, block %0d ended in clock %0d",
                                               what, block + 1, sync_clock, block, end_clock));
      blk_sync_lag[(sync_clock - end_clock >= 2) ? 2 : int'(sync_clock - end_clock)]++;
      if (last.offset + last.length == BlockBytes) blk_exact++;
      blk_last_kind[last.kind]++;
      blk_last_size[(last.length > 32) ? 32 : last.length]++;
      if (next_clock >= 0) begin
        blk_next_kind[next_kind]++;
        blk_next_size[(next_length > 32) ? 32 : next_length]++;
        if (next_clock <= end_clock + 1) begin
          waiting++;
          if (last_clock == end_clock) split++;
        end
      end
      if (codec_on) begin
        bit full;
        full = 1'b1;
        for (int s = 0; s < NumSubch; s++) begin
          bit [127:0] context_bytes;
          for (int k = 0; k < 16; k++) context_bytes[8*k+:8] = blocks_byte(block + 1, SyncBytes + 16 * s + k);
          if (context_bytes == '0) full = 1'b0;
        end
        blk_context_blocks++;
        if (full) blk_context_full++;
      end
    end
    blk_ends += ends;
    blk_waiting += waiting;
    blk_inside += split;
    $display("blocks %s: %0d block ends, %0d with the next block's first record packed by the clock after the end, %0d of them inside a clock",
             what, ends, waiting, split);
  endtask

  function automatic void blocks_report(string what);
    string text;
    $display("blocks %s: %0d block ends in all, %0d with records waiting, %0d inside a clock, %0d filled exactly; sync record in the clock of the end %0d, one clock later %0d, later %0d",
             what, blk_ends, blk_waiting, blk_inside, blk_exact, blk_sync_lag[0], blk_sync_lag[1], blk_sync_lag[2]);
    text = "";
    for (int k = 0; k < KindNames; k++) begin
      if (blk_last_kind[k] != 0 || blk_next_kind[k] != 0) begin
        text = {text, $sformatf(" %s %0d/%0d", blocks_kind_name(k), blk_last_kind[k], blk_next_kind[k])};
      end
    end
    $display("blocks %s: kind of the last record and of the next block's first:%s", what, text);
    text = "";
    for (int n = 1; n <= 32; n++) begin
      if (blk_last_size[n] != 0 || blk_next_size[n] != 0) begin
        text = {text, $sformatf(" %0d:%0d/%0d", n, blk_last_size[n], blk_next_size[n])};
      end
    end
    $display("blocks %s: bytes of the last record and of the next block's first:%s", what, text);
    if (codec_on) begin
      $display("blocks %s: %0d of %0d sync records carry a non-zero context for every subchannel", what,
               blk_context_full, blk_context_blocks);
    end
  endfunction

  function automatic void blocks_collect(input chandle dec, output blk_decoded_t records[$]);
    int kind;
    int subch;
    longint unsigned index;
    longint unsigned line;
    longint unsigned ts;
    longint unsigned field_a;
    longint unsigned field_b;
    longint unsigned field_c;
    records.delete();
    while (pd_dpi_dec_pop(dec, kind, subch, index, line, ts, field_a, field_b, field_c) != 0) begin
      records.push_back('{kind: kind, subch: subch, index: index, line: line, ts: ts, a: field_a, b: field_b});
    end
  endfunction

  // Every whole block decoded on its own from its sync record, as software that starts there would, against
  // the monitor's decode of the same records. A row that such a decoder does not hold yet must be one that the
  // full decode knows.
  task automatic blocks_decode_alone(input blk_decoded_t full[$], input bit line_pad);
    chandle alone;
    int starts [longint unsigned];
    longint unsigned blocks;
    longint unsigned unavailable;
    alone = pd_dpi_dec_new(null, NumSubch, TsWidth, "alone");
    pd_dpi_dec_codec(alone, int'(codec_on));
    pd_dpi_dec_line_pad(alone, int'(line_pad));
    foreach (full[i]) begin
      if (full[i].kind == KindSync) starts[full[i].a] = i;
    end
    blocks = 0;
    unavailable = 0;
    for (longint unsigned block = 0; blocks_whole(block); block++) begin
      blk_decoded_t own [$];
      int errors_before;
      int new_errors;
      int position;
      int bad;
      pd_dpi_dec_begin(alone, 0, 0, 0);
      pd_dpi_dec_keep(alone, 1);
      new_errors = 0;
      for (int l = 0; l < LinesPerBlock; l++) begin
        if (l == LinesPerBlock - 1) new_errors += pd_dpi_dec_tail(alone, shadow[block * LinesPerBlock + longint'(l)]);
        else new_errors += pd_dpi_dec_line(alone, shadow[block * LinesPerBlock + longint'(l)]);
      end
      new_errors += pd_dpi_dec_finish(alone, 1, 1);
      check(new_errors == 0, $sformatf("block %0d decoded alone: %0d errors", block, new_errors));
      blocks_collect(alone, own);
      if (!starts.exists(block)) begin
        check(1'b0, $sformatf("block %0d is not in the monitor's decode", block));
        continue;
      end
      position = starts[block];
      bad = 0;
      foreach (own[i]) begin
        blk_decoded_t want;
        if (position + i >= full.size()) begin
          bad++;
          continue;
        end
        want = full[position+i];
        if (want.kind != own[i].kind || want.index != own[i].index || want.ts != own[i].ts || want.a != own[i].a) begin
          bad++;
        end else if (own[i].kind == KindCommand) begin
          if (own[i].b[33]) begin
            unavailable++;
            if (!want.b[32]) bad++;
          end else if (own[i].b[32:0] != want.b[32:0]) begin
            bad++;
          end
        end else if (own[i].b != want.b) begin
          bad++;
        end
        if (bad == 1 && errors == 0) begin
          $display("block %0d decoded alone, record %0d: kind 0x%0h index %0d ts 0x%0h a 0x%0h b 0x%0h, full decode kind 0x%0h index %0d ts 0x%0h a 0x%0h b 0x%0h",
                   block, i, own[i].kind, own[i].index, own[i].ts, own[i].a, own[i].b, want.kind, want.index, want.ts,
                   want.a, want.b);
        end
      end
      if (starts.exists(block + 1)) begin
        check(own.size() == starts[block+1] - position,
              $sformatf("block %0d decoded alone gives %0d records, the full decode %0d", block, own.size(),
                        starts[block+1] - position));
      end
      check(bad == 0, $sformatf("block %0d decoded alone: %0d records differ from the full decode", block, bad));
      blocks++;
    end
    pd_dpi_dec_free(alone);
    $display("blocks: %0d blocks decoded each from its own sync record alone, %0d rows not yet available", blocks,
             unavailable);
    check(blocks > 0, "no whole block to decode alone");
  endtask

  // planned raw traffic and the layout that the trace format gives it

  typedef enum int {
    StepClock,
    StepPause,
    StepMeet
  } step_e;

  typedef struct {
    step_e kind;
    bundle_t bundle;
    bit load;
    longint unsigned value;
    bit trigger;
    int delay;
  } plan_step_t;

  plan_step_t plan [$];
  bit plan_carry [NumSubch];
  bundle_t plan_expect [longint unsigned];
  bit plan_feeding;
  int plan_timeout;

  // the layout: block, bytes used in it, records so far, and the records before each block
  longint unsigned model_block;
  int model_pos;
  longint unsigned model_records;
  longint unsigned model_first [$];
  bit model_trig_set;
  longint unsigned model_trig_index;
  longint unsigned model_trig_block;
  int model_trig_pos;

  function automatic void model_reset();
    model_block = 0;
    model_pos = SyncBytes;
    model_records = 0;
    model_first.delete();
    model_first.push_back(0);
    model_trig_set = 1'b0;
    density = 450;
    max_per_clock = 5;
    plan.delete();
    for (int s = 0; s < NumSubch; s++) plan_carry[s] = 1'b0;
  endfunction

  function automatic void model_place(int length, bit trigger);
    if (model_pos + length > BlockBytes) begin
      model_block++;
      model_pos = SyncBytes;
      model_first.push_back(model_records);
    end
    if (trigger && !model_trig_set) begin
      model_trig_set = 1'b1;
      model_trig_index = model_records;
      model_trig_block = model_block;
      model_trig_pos = model_pos;
    end
    model_pos += length;
    model_records++;
  endfunction

  // the drain's idle flush pads the open line to its end
  function automatic void model_pad();
    if (model_pos % 64 != 0) model_pos = (model_pos / 64 + 1) * 64;
  endfunction

  // records in trace order: the time load, phase 0, the trigger of the clock, then phases 1 to 7
  function automatic void plan_push(plan_step_t step);
    if (step.kind == StepClock) begin
      if (step.load) model_place(24, 1'b0);
      for (int p = 0; p < 8; p++) begin
        for (int s = 0; s < NumSubch; s++) begin
          if (step.bundle[s][p].valid) model_place(RawBytes, 1'b0);
        end
        if (p == 0 && step.trigger) model_place(16, 1'b1);
      end
    end else begin
      model_pad();
    end
    plan.push_back(step);
  endfunction

  function automatic int bundle_count(bundle_t bundle);
    int count;
    count = 0;
    for (int s = 0; s < NumSubch; s++) count += slots_used(bundle[s]);
    return count;
  endfunction

  // a clock of dense random commands, or of exactly count of them, with phase 0 left free if asked
  function automatic plan_step_t plan_clock(int count, bit phase0_free, bit load);
    plan_step_t step;
    int left;
    step.kind = StepClock;
    step.bundle = '0;
    step.load = load;
    step.value = {16'h0, 16'($urandom_range(16'hFFFF)), 32'($urandom())} & TsMask;
    step.trigger = 1'b0;
    step.delay = 0;
    left = count;
    for (int s = 0; s < NumSubch; s++) begin
      bit carry_out;
      int here;
      if (count < 0) begin
        here = random_count();
      end else begin
        int low;
        int high;
        low = left - 5 * (NumSubch - 1 - s);
        if (low < 0) low = 0;
        high = (left < 5) ? left : 5;
        here = (s == NumSubch - 1) ? left : $urandom_range(high, low);
        left -= here;
      end
      step.bundle[s] = place(here, 1'b0, plan_carry[s] || phase0_free, carry_out);
      plan_carry[s] = carry_out;
    end
    return step;
  endfunction

  // dense clocks, with a time load in about one in thirty, until exactly pos bytes of the block are used; a
  // position near the block's start is reached from the previous block's last record
  function automatic bit model_block_done();
    return model_pos + RawBytes > BlockBytes;
  endfunction

  function automatic void plan_fill(longint unsigned block, int pos);
    int guard;
    guard = 0;
    if (pos < SyncBytes + 10 * RawBytes && block > 0 && !(model_block + 1 == block && model_block_done())) begin
      plan_fill(block - 1, BlockBytes - 4);
    end
    while (guard < 100000) begin
      int gap;
      guard++;
      if (model_block == block) gap = pos - model_pos;
      else if (model_block + 1 == block && model_block_done()) gap = pos - SyncBytes;
      else gap = 1000 * RawBytes;
      if (model_block > block || gap < 0 || gap % RawBytes != 0) begin
        check(1'b0, $sformatf("plan: the layout passed block %0d byte %0d (block %0d byte %0d)", block, pos,
                              model_block, model_pos));
        return;
      end
      if (gap / RawBytes <= 5 * NumSubch) begin
        plan_push(plan_clock(gap / RawBytes, 1'b0, 1'b0));
        return;
      end
      plan_push(plan_clock(-1, 1'b0, gap / RawBytes > 5 * NumSubch + 2 && $urandom_range(29) == 0));
    end
  endfunction

  function automatic void plan_dense(int clocks);
    for (int c = 0; c < clocks; c++) plan_push(plan_clock(-1, 1'b0, $urandom_range(29) == 0));
  endfunction

  function automatic void plan_until_block(longint unsigned block);
    while (model_block < block) plan_push(plan_clock(-1, 1'b0, $urandom_range(29) == 0));
  endfunction

  // the trigger clock: phase 0 free, so that the trigger follows the records of the clocks before it
  function automatic void plan_trigger(bit commands_after);
    plan_step_t step;
    step = plan_clock(commands_after ? -1 : 0, 1'b1, 1'b0);
    step.trigger = 1'b1;
    plan_push(step);
  endfunction

  function automatic longint unsigned model_block_of(longint unsigned index);
    longint unsigned block;
    block = 0;
    while (block + 1 < model_first.size() && model_first[block+1] <= index) block++;
    return block;
  endfunction

  // Feeds the plan into the bundle queue PlanLead clocks ahead, so that the bundle pushed in clock c is on the
  // tap in clock c + PlanLead, which the sampling edge checks. A pause stops the bundles until the drain has
  // flushed the open line. A meeting pause resumes delay clocks after the flush is due, TIMEOUT clocks after
  // the later of the last burst and the last line change.
  task automatic plan_feed();
    bit restart;
    plan_feeding = 1'b1;
    @(negedge clk);
    check(bundle_queue.size() == 0 && load_queue.size() == 0, "the bundle queue is not empty at the start of the plan");
    restart = 1'b1;
    while (plan.size() > 0 || bundle_queue.size() > 0) begin
      if (plan.size() > 0 && plan[0].kind != StepClock) begin
        if (bundle_queue.size() == 0 && plan_expect.size() == 0) begin
          plan_wait_pause(plan.pop_front());
          restart = 1'b1;
          continue;
        end
      end else if (plan.size() > 0) begin
        for (int k = 0; k < (restart ? PlanLead : 1) && plan.size() > 0 && plan[0].kind == StepClock; k++) begin
          plan_step_t step;
          longint unsigned target;
          target = cycle + (restart ? longint'(k) + 1 : PlanLead);
          step = plan.pop_front();
          plan_expect[target] = step.bundle;
          if (step.trigger) plan_place_trigger(target);
          bundle_queue.push_back(step.bundle);
          load_queue.push_back('{load: step.load, value: step.value});
        end
        restart = 1'b0;
      end
      @(negedge clk);
    end
    plan_feeding = 1'b0;
  endtask

  task automatic plan_place_trigger(input longint unsigned target);
    fork
      begin
        logic [31:0] unused;
        apb_placed(1'b1, RegSwTrigger, 32'h1, target, unused);
        pd_dpi_sb_trigger(sb, 8 * target, (8 * target + offset) & TsMask, 0);
      end
    join_none
  endtask

  task automatic plan_wait_pause(input plan_step_t pause);
    int waited;
    waited = 0;
    while (cycle < blk_last_pack + 30 || cycle < blk_last_burst + 30) begin
      @(negedge clk);
      waited++;
    end
    if (pause.kind == StepPause) begin
      while ((axi_mem.acked_bytes / 64 != monitor_lines || open_line_used()) && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      check(axi_mem.acked_bytes / 64 == monitor_lines && !open_line_used(),
            $sformatf("pause: %0d lines acknowledged, the packer closed %0d (open line %s) %0d clocks into the pause",
                      axi_mem.acked_bytes / 64, monitor_lines, open_line_used() ? "holds records" : "empty", waited));
    end else begin
      longint unsigned due;
      due = ((blk_last_pack > blk_last_burst) ? blk_last_pack : blk_last_burst) + longint'(plan_timeout);
      while (longint'(cycle) < longint'(due) + pause.delay) @(negedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (rst_ni && plan_expect.exists(cycle)) begin
      check(tap == plan_expect[cycle], $sformatf("plan: the tap of clock %0d is not the planned bundle", cycle));
      plan_expect.delete(cycle);
    end
  end

  // a capture of planned raw traffic, started with the traffic generator idle
  task automatic plan_begin(input logic [31:0] ctrl);
    traffic = TrafficIdle;
    skid_limit = 0;
    force_phases = 0;
    bundle_queue.delete();
    load_queue.delete();
    plan_expect.delete();
    blocks_watch_begin();
    if (ctrl[CtrlAxiMode]) axi_begin(ctrl & ~CtrlAxi);
    else begin_capture(ctrl);
  endtask

  task automatic plan_run(input int limit);
    int waited;
    fork
      plan_feed();
    join_none
    #1;
    waited = 0;
    while (plan_feeding && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(!plan_feeding, $sformatf("the plan was not fed within %0d clocks", limit));
  endtask

  // dense random traffic of every record kind: violations of the ACT rules on both subchannels, sequencer
  // records on ACTs, violations and timeouts, overload phases with skid and trace FIFO gaps, and time loads

  task automatic blocks_mixed_setup();
    for (int n = 0; n < NumTimingRegs; n++) begin
      apb_write(RegTiming0 + 16'(4 * n), 32'(4 + n % 9));
    end
    apb_write(RegRuleEnableLo, BlocksRules);
    apb_write(RegRuleEnableHi, 32'h0);
    apb_write(StatsBase + 16'(StatsWindow), 32'd1024);
    boundary_sequencer();
  endtask

  function automatic logic [31:0] blocks_mixed_ctrl();
    return (32'h1 << CtrlChecker) | (Cfg.HasStats ? (32'h1 << CtrlStats) : 32'h0);
  endfunction

  task automatic blocks_mixed(input int clocks, input bit until_end);
    int spent;
    spent = 0;
    while (spent < clocks && (!until_end || dut.capturing)) begin
      int pick;
      int span;
      pick = $urandom_range(99);
      traffic = TrafficRandom;
      skid_limit = SkidSafeLimit;
      density = $urandom_range(600, 250);
      max_per_clock = 5;
      span = $urandom_range(30, 4);
      if (pick < 15) begin
        traffic = TrafficOverload;
        skid_limit = 0;
        span = $urandom_range(16, 4);
      end else if (pick < 45) begin
        // Loads only move the time forward, because the decoder checks a violation against the last commands
        // of its timestamp, and a load back in time would give two of them the same timestamp.
        system_time_load((8 * cycle + offset + longint'($urandom_range(20000, 100))) & TsMask, 1'b1);
        spent += 3;
      end
      for (int c = 0; c < span && (!until_end || dut.capturing); c++) @(posedge clk);
      spent += span;
    end
    traffic = TrafficRandom;
    skid_limit = SkidSafeLimit;
  endtask

  task automatic blocks_next_capture();
    ctrl_value = 32'h0;
    apb_write(RegCtrl, 32'h0);
    apb_write(RegIrqStatus, 32'hFFFF_FFFF);
    repeat (4) @(posedge clk);
  endtask

  // on-chip registers once the buffer has stopped or frozen with the first block not written at limit
  task automatic blocks_check_end(input string what, input longint unsigned kept, input longint unsigned records,
                                  input bit frozen);
    logic [31:0] value;
    longint unsigned limit;
    limit = kept + BufferBlocks;
    expect_reg(RegOldestLine, 32'((kept * LinesPerBlock) % BufferLines), '1, {what, ": OLDEST_LINE"});
    expect_reg(RegWriteLine, 32'((limit * LinesPerBlock) % BufferLines), '1, {what, ": WRITE_LINE"});
    expect_reg(RegRecords, 32'(records), '1, {what, ": RECORDS"});
    expect_reg(RegBlockSeq, 32'(limit - 1), '1, {what, ": BLOCK_SEQ (the last block written)"});
    apb_read(RegStatus, value);
    check(!value[StatusCapturing] && value[StatusDone] && value[StatusFrozen] == frozen &&
            value[StatusWrapped] == (kept > 0),
          $sformatf("%s: STATUS 0x%08h", what, value));
  endtask

  // aimed block ends: after a quiet spell the packer has taken every record, so the room left in the block is
  // known, and a pattern whose records all have one coded size, or that makes records of one kind, is run
  // across the block end; an attempt whose block ends on another record is made again at a later block

  typedef enum int {
    AimSize,
    AimKind
  } aim_e;

  // bytes packed since the capture start, the open line read up to its last non-zero byte
  function automatic longint unsigned blocks_stream_pos();
    longint unsigned used;
    used = 0;
    if (open_pending) begin
      for (int k = 63; k >= 0 && used == 0; k--) begin
        if (open_line[8*k+:8] != 8'h00) used = k + 1;
      end
    end
    return 64 * monitor_lines + used;
  endfunction

  function automatic pd_slot_t aim_slot(int cmd, int subch, longint unsigned addr);
    pd_slot_t slot;
    slot = refresh_slot(cmd, 0, 1 + subch, 1);
    slot.addr = pd_addr_t'(addr);
    return slot;
  endfunction

  // Patterns, n the clock from 0. Sizes: NEXT with repeat (1) and short delta (2), CMDS (PREpb) with repeat
  // (3) and short (4), ACTF with repeat (5), CMDF (MRW) with repeat (6) and short (7), COL with its row after a
  // filtered ACT and short (8), and with a time load in every other clock the absolute forms of CMDS (9), COL
  // (10), ACTF (11), CMDF (12) and COL with its row (13). Two commands at phases 0 and 4 repeat the delta of
  // 4 CK, at phases 0 and 3 they alternate 3 and 5 CK. A load in every clock would fill the time-load queue
  // within a statistics dump, and a lost load leaves the decoder without the time offset.
  function automatic bundle_t aim_size_bundle(int size, int n, output bit load);
    bundle_t bundle;
    int second;
    bundle = '0;
    load = size >= 9 && n % 2 == 0;
    if (size >= 9 && !load) return bundle;
    second = (size inside {2, 4, 7}) ? 3 : 4;
    for (int s = 0; s < NumSubch; s++) begin
      longint unsigned row;
      row = longint'((1000 * n + 77 * s) % 262144);
      case (size)
        1, 2: begin
          if (n == 0) begin
            bundle[s][0] = aim_slot(CmdAct, s, row);
          end else begin
            bundle[s][0] = aim_slot(CmdRd, s, (16 * n) % 2048);
            bundle[s][second] = aim_slot(CmdRd, s, (16 * n + 8) % 2048);
          end
        end
        3, 4: begin
          bundle[s][0] = aim_slot(CmdPrePb, s, 0);
          bundle[s][second] = aim_slot(CmdPrePb, s, 0);
        end
        5: begin
          bundle[s][0] = aim_slot(CmdAct, s, row);
          bundle[s][4] = aim_slot(CmdAct, s, (row + 500) % 262144);
        end
        6, 7: begin
          bundle[s][0] = aim_slot(CmdMrw, s, 1 + $urandom_range(16'hFFFE));
          bundle[s][second] = aim_slot(CmdMrw, s, 1 + $urandom_range(16'hFFFE));
        end
        8: begin
          bundle[s][0] = aim_slot(CmdAct, s, row);
          bundle[s][(n % 2 == 0) ? 2 : 5] = aim_slot(CmdRd, s, $urandom_range(2047));
        end
        9: bundle[s][0] = aim_slot(CmdPrePb, s, 0);
        10: begin
          if (n == 0) bundle[s][0] = aim_slot(CmdAct, s, row);
          else bundle[s][0] = aim_slot(CmdRd, s, $urandom_range(2047));
        end
        11: bundle[s][0] = aim_slot(CmdAct, s, row);
        12: bundle[s][0] = aim_slot(CmdMrw, s, 1 + $urandom_range(16'hFFFE));
        default: begin
          bundle[s][0] = aim_slot(CmdAct, s, row);
          bundle[s][4] = aim_slot(CmdRd, s, $urandom_range(2047));
        end
      endcase
    end
    return bundle;
  endfunction

  // Kinds: skid gaps from eight commands a clock on subchannel 0 and, once its skid buffer is full, seven, of
  // which five are taken and two lost, so that each clock ends a loss run of its own; time loads in every
  // other clock; two ACTs of one bank in every clock for violations; and one ACT a clock with the rules off,
  // of which the sequencer records every fifth.
  function automatic bundle_t aim_kind_bundle(int kind, int n, output bit load);
    bundle_t bundle;
    bundle = '0;
    load = kind == 2 && n % 2 == 0;
    if (kind == 2 && !load) return bundle;
    case (kind)
      1: begin
        bit carry_out;
        bundle[0] = place((n < 8) ? 8 : 7, 1'b1, 1'b0, carry_out);
      end
      2: for (int s = 0; s < NumSubch; s++) bundle[s][0] = aim_slot(CmdPrePb, s, 0);
      4: for (int s = 0; s < NumSubch; s++) bundle[s][0] = aim_slot(CmdAct, s, $urandom_range(18'h3FFFF));
      default: begin
        for (int s = 0; s < NumSubch; s++) begin
          bundle[s][0] = aim_slot(CmdAct, s, $urandom_range(18'h3FFFF));
          bundle[s][4] = aim_slot(CmdAct, s, $urandom_range(18'h3FFFF));
        end
      end
    endcase
    return bundle;
  endfunction

  task automatic aim_filters(input bit on);
    qual_filter_t filter;
    filter = '{default: '0};
    filter.enable = on;
    filter.exclude = 1'b1;
    filter.mask[RawCmd+:5] = 5'h1F;
    filter.match[RawCmd+:5] = 5'(CmdAct);
    for (int s = 0; s < NumSubch; s++) qual_write_filter(s, 0, filter);
  endtask

  // the block's last record and the next block's first, once the block's last line has closed
  function automatic void aim_block_end(input longint unsigned block, output blk_record_t last, output int next_kind);
    blk_record_t here [$];
    int next_length;
    blocks_parse(block, BlockBytes, here);
    last = (here.size() > 0) ? here[here.size()-1] : '{offset: 0, length: 0, kind: KindNames - 1};
    next_length = blocks_length(block + 1, SyncBytes + blocks_context_bytes(block + 1), next_kind);
    if (next_length == 0) next_kind = KindNames - 1;
  endfunction

  // one attempt; returns whether the block ended on the record aimed at
  task automatic blocks_aim_once(input aim_e aim, input int value, output bit hit);
    longint unsigned position;
    longint unsigned block;
    longint unsigned value_base;
    int room;
    int n;
    blk_record_t last;
    int next_kind;
    bit rules_off;
    bit sequencer_off;
    hit = 1'b0;
    rules_off = !(aim == AimKind && value == 3);
    sequencer_off = !(aim == AimKind && value inside {3, 4});

    // dense traffic up to about a thousand bytes before the block end, with the bytes still in the trace path
    // (about 15 clocks of records) counted, then quiet
    traffic = TrafficRandom;
    skid_limit = SkidSafeLimit;
    density = 450;
    max_per_clock = 5;
    n = 0;
    while (BlockBytes - int'(blocks_stream_pos() % BlockBytes) > (codec_on ? 1800 : 2800) && n < 2000 &&
           dut.capturing) begin
      @(posedge clk);
      n++;
    end
    traffic = TrafficIdle;
    repeat (QuietClocks) @(posedge clk);
    if (!dut.capturing) return;
    position = blocks_stream_pos();
    block = position / BlockBytes;
    room = BlockBytes - int'(position % BlockBytes);
    if (room < 160) return;

    // patterns of one size, free of violation, sequencer and statistics records
    if (rules_off) apb_write(RegRuleEnableLo, 32'h0);
    if (sequencer_off) apb_write(TrigBase + 16'(SeqCtrl), 32'h0);
    apb_write(RegCtrl, ctrl_value & ~(32'h1 << CtrlStats));
    if (aim == AimSize && value inside {8, 13}) aim_filters(1'b1);
    skid_limit = 0;
    repeat (8) @(posedge clk);
    value_base = (8 * cycle + offset + 64'd100000) & TsMask;
    n = 0;
    while (!blk_close.exists(block * LinesPerBlock + LinesPerBlock - 1) && n < 4000) begin
      bundle_t bundle;
      bit load;
      @(negedge clk);
      if (bundle_queue.size() < 4) begin
        bundle = (aim == AimSize) ? aim_size_bundle(value, n, load) : aim_kind_bundle(value, n, load);
        bundle_queue.push_back(bundle);
        load_queue.push_back('{load: load, value: (value_base + 64'd4096 * longint'(n)) & TsMask});
        n++;
      end
    end
    repeat (4) @(negedge clk);
    while (bundle_queue.size() > 0) @(posedge clk);
    load_queue.delete();
    skid_limit = SkidSafeLimit;
    repeat (QuietClocks) @(posedge clk);
    if (aim == AimSize && value inside {8, 13}) aim_filters(1'b0);
    apb_write(RegCtrl, ctrl_value);
    if (rules_off) apb_write(RegRuleEnableLo, BlocksRules);
    if (sequencer_off) apb_write(TrigBase + 16'(SeqCtrl), 32'h1);
    check(blk_close.exists(block * LinesPerBlock + LinesPerBlock - 1),
          $sformatf("aim: block %0d did not end in %0d clocks of the pattern", block, n));
    if (!blk_close.exists(block * LinesPerBlock + LinesPerBlock - 1)) return;
    aim_block_end(block, last, next_kind);
    if (aim == AimSize) hit = last.kind == 0 && last.length == value;
    else hit = last.kind == value || next_kind == value;
    $display("aim %s %0d: block %0d with %0d bytes left after the quiet ends on a %s of %0d bytes, the next block opens with a %s%s",
             aim == AimSize ? "size" : "kind", value, block, room, blocks_kind_name(last.kind), last.length,
             blocks_kind_name(next_kind), hit ? "" : ", again");
  endtask

  // with required clear a miss is only logged, and the test's count of kinds at block ends decides
  task automatic blocks_aim(input aim_e aim, input int value, input int tries, input bit required);
    bit hit;
    hit = 1'b0;
    for (int t = 0; t < tries && !hit && dut.capturing; t++) blocks_aim_once(aim, value, hit);
    if (required) begin
      check(hit, $sformatf("aim: no block ended on the %s %0d in %0d tries", aim == AimSize ? "size" : "kind", value,
                           tries));
    end
    traffic = TrafficRandom;
  endtask

  // stop mode on chip: dense traffic of every kind fills the ring while records keep coming, and planned
  // raw traffic puts a software trigger record at the last block's end

  task automatic blocks_stop_mixed(input int capture);
    string what;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    logic [31:0] records;
    what = $sformatf("stop %0d", capture);
    blocks_next_capture();
    traffic = TrafficIdle;
    blocks_watch_begin();
    begin_capture(blocks_mixed_ctrl());
    if (capture == 0) begin
      for (int kind = 1; kind < 5; kind++) blocks_aim(AimKind, kind, 3, 1'b0);
    end
    blocks_mixed(4 * BufferLines * 4, 1'b1);
    check(!dut.capturing, $sformatf("%s: capture still on after the traffic", what));
    blocks_mixed(100, 1'b0);
    boundary_disarm();
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);
    blocks_scan(what);
    apb_read(RegRecords, records);
    if (shadow.exists(BufferLines)) begin
      check(records == 32'(blocks_field(BufferBlocks, 16, 8)),
            $sformatf("%s: RECORDS %0d, the sync record of block %0d counts %0d before it", what, records,
                      BufferBlocks, blocks_field(BufferBlocks, 16, 8)));
    end
    blocks_check_end(what, 0, records, 1'b0);
    read_buffer(1'b0, 1'b1, 1'b1, lines, first_seq, first_count);
    check(lines == BufferLines, $sformatf("%s: the buffer holds %0d lines, it has %0d", what, lines, BufferLines));
    check(records == 32'(pd_dpi_dec_count(buf_dec, CountRecords)),
          $sformatf("%s: RECORDS %0d, the buffer holds %0d", what, records, pd_dpi_dec_count(buf_dec, CountRecords)));
    boundary_sequencer();
  endtask

  // The trigger record is the last record of the last block (exactly filling it), or it lies 12 bytes from the
  // end and a time load that does not fit follows it, or it would open the block after the last and is
  // discarded with TRIG_COUNT and TRIG_LINE left as they were.
  task automatic blocks_stop_planned(input string aim);
    string what;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    logic [31:0] trig_count_before;
    logic [31:0] trig_line_before;
    logic [31:0] value;
    bit kept;
    longint unsigned last;
    what = {"stop ", aim};
    model_reset();
    last = BufferBlocks - 1;
    if (aim == "end") begin
      plan_fill(last, BlockBytes - 16);
      plan_trigger(1'b1);
    end else if (aim == "pad") begin
      plan_fill(last, BlockBytes - 28);
      plan_trigger(1'b0);
      plan_push(plan_clock(-1, 1'b0, 1'b1));
    end else begin
      plan_fill(last, BlockBytes - 4);
      plan_trigger(1'b1);
    end
    plan_until_block(BufferBlocks + 1);
    plan_dense(20);
    kept = model_trig_block <= last;
    blocks_next_capture();
    plan_begin(32'h0);
    apb_read(RegTrigCount, trig_count_before);
    apb_read(RegTrigLine, trig_line_before);
    plan_run(20000);
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);
    blocks_scan(what);
    blocks_check_end(what, 0, model_first[BufferBlocks], 1'b0);
    apb_read(RegStatus, value);
    check(value[StatusTriggered] == kept, $sformatf("%s: STATUS 0x%08h, the trigger record %s", what, value,
                                                    kept ? "was packed" : "would open the block after the last"));
    apb_read(RegIrqStatus, value);
    check(value[IrqTrigger] == kept, $sformatf("%s: IRQ_STATUS 0x%08h", what, value));
    if (kept) begin
      expect_reg(RegTrigCount, 32'(model_trig_index), '1, {what, ": TRIG_COUNT"});
      expect_reg(RegTrigLine, 32'((model_trig_block * LinesPerBlock + longint'(model_trig_pos / 64)) % BufferLines), '1,
                 {what, ": TRIG_LINE"});
    end else begin
      expect_reg(RegTrigCount, trig_count_before, '1, {what, ": TRIG_COUNT after a discarded trigger"});
      expect_reg(RegTrigLine, trig_line_before, '1, {what, ": TRIG_LINE after a discarded trigger"});
    end
    blocks_check_model(what, BufferBlocks);
    read_buffer(1'b0, 1'b1, 1'b1, lines, first_seq, first_count);
    check(lines == BufferLines && pd_dpi_dec_count(buf_dec, CountRecords) == model_first[BufferBlocks],
          $sformatf("%s: the buffer holds %0d lines and %0d records, expected %0d and %0d", what, lines,
                    pd_dpi_dec_count(buf_dec, CountRecords), BufferLines, model_first[BufferBlocks]));
    check(pd_dpi_dec_count(buf_dec, CountTriggers) == longint'(kept),
          $sformatf("%s: %0d trigger records in the buffer", what, pd_dpi_dec_count(buf_dec, CountTriggers)));
  endtask

  // the layout of the packer's lines against the plan: records per block, and the trigger record's place
  task automatic blocks_check_model(input string what, input longint unsigned blocks);
    blk_decoded_t full [$];
    int found;
    for (longint unsigned block = 0; block < blocks && block + 1 < model_first.size(); block++) begin
      blk_record_t here [$];
      if (!blocks_whole(block)) begin
        check(1'b0, $sformatf("%s: block %0d was not packed whole", what, block));
        continue;
      end
      blocks_parse(block, BlockBytes, here);
      check(here.size() == model_first[block+1] - model_first[block],
            $sformatf("%s: block %0d holds %0d records, the plan puts %0d in it", what, block, here.size(),
                      model_first[block+1] - model_first[block]));
    end
    blocks_collect(mon_dec, full);
    found = 0;
    foreach (full[i]) begin
      if (full[i].kind == KindTrigger && full[i].a[7:0] == 0) begin
        found++;
        check(model_trig_set && full[i].index == model_trig_index &&
                full[i].line == model_trig_block * LinesPerBlock + longint'(model_trig_pos / 64),
              $sformatf("%s: trigger record %0d in line %0d, the plan puts record %0d in line %0d", what,
                        full[i].index, full[i].line, model_trig_index,
                        model_trig_block * LinesPerBlock + longint'(model_trig_pos / 64)));
      end
    end
    if (model_trig_set && model_trig_block < blocks) begin
      check(found == 1, $sformatf("%s: %0d software trigger records at the packer", what, found));
    end
  endtask

  task automatic run_blocks_stop();
    check(NumSubch > 1 && Cfg.HasChecker, "the block-end tests need two subchannels and the checker");
    pd_dpi_dec_keep(mon_dec, 1);
    apb_write(RegIrqEnable, 32'h0000_0002);
    blocks_mixed_setup();
    for (int capture = 0; capture < 3; capture++) blocks_stop_mixed(capture);
    boundary_disarm();
    if (!codec_on) begin
      blocks_stop_planned("end");
      blocks_stop_planned("pad");
      blocks_stop_planned("open");
    end
    blocks_report("stop");
    check(blk_inside > 0, "no block end inside a clock");
    for (int k = 0; k < 5; k++) begin
      check(blk_last_kind[k] + blk_next_kind[k] > 0,
            $sformatf("no %s record at a block end", blocks_kind_name(k)));
    end
  endtask

  // trigger mode on chip and in the memory ring: the trigger record ends a block exactly,
  // ends it with a time load that does not fit behind it, opens a block, or lies inside one, with
  // PRETRIG_DEPTH zero, beyond the ring (the oldest block kept, which the trigger's block fills up to the
  // freeze), or at the last record of a block or the first of the next

  typedef struct {
    string aim;
    string depth;
    int back;
  } trig_case_t;

  function automatic void blocks_trigger_cases(input string group, output trig_case_t cases[$]);
    cases.delete();
    if (group == "edge") begin
      cases.push_back('{aim: "end", depth: "zero", back: 0});
      cases.push_back('{aim: "open", depth: "zero", back: 0});
      cases.push_back('{aim: "pad", depth: "zero", back: 0});
      cases.push_back('{aim: "end", depth: "far", back: 0});
      cases.push_back('{aim: "open", depth: "far", back: 0});
      cases.push_back('{aim: "pad", depth: "far", back: 0});
    end else if (group == "depth") begin
      cases.push_back('{aim: "mid", depth: "last", back: 5});
      cases.push_back('{aim: "mid", depth: "first", back: 4});
      cases.push_back('{aim: "end", depth: "last", back: -1});
      cases.push_back('{aim: "mid", depth: "first", back: -1});
      cases.push_back('{aim: "open", depth: "last", back: -1});
      cases.push_back('{aim: "end", depth: "first", back: 0});
    end else begin
      check(1'b0, $sformatf("unknown trigger case group %s", group));
    end
  endfunction

  // Plans the case with the trigger in block target (the one after it when the trigger opens a block) and
  // gives the depth, the kept block and whether the pre-trigger record was gone. back -1 names the block
  // just out of reach for "last" and the oldest block in reach for "first".
  function automatic void blocks_trigger_plan(input trig_case_t tc, input longint unsigned target,
                                              input longint unsigned reach, output longint unsigned depth,
                                              output longint unsigned kept, output bit gone);
    longint unsigned trig_block;
    longint unsigned oldest;
    longint unsigned pre_block;
    longint unsigned back;
    model_reset();
    case (tc.aim)
      "end": begin
        plan_fill(target, BlockBytes - 16);
        plan_trigger(1'b1);
      end
      "pad": begin
        plan_fill(target, BlockBytes - 28);
        plan_trigger(1'b0);
        plan_push(plan_clock(-1, 1'b0, 1'b1));
      end
      "open": begin
        plan_fill(target - 1, BlockBytes - 4);
        plan_trigger(1'b1);
      end
      default: begin
        plan_fill(target, SyncBytes + RawBytes * $urandom_range(300, 40));
        plan_trigger(1'b1);
      end
    endcase
    plan_dense(4);
    trig_block = model_trig_block;
    oldest = (trig_block + 1 >= reach) ? trig_block + 1 - reach : 0;
    back = (tc.back >= 0) ? longint'(tc.back) : ((tc.depth == "last") ? reach : reach - 1);
    pre_block = trig_block - back;
    case (tc.depth)
      "zero": depth = 0;
      "far": depth = 64'h00FF_FFFF;
      "last": depth = model_trig_index - (model_first[pre_block+1] - 1);
      default: depth = model_trig_index - model_first[pre_block];
    endcase
    gone = depth > model_trig_index || model_block_of(model_trig_index - depth) < oldest;
    kept = gone ? oldest : model_block_of(model_trig_index - depth);
    plan_until_block(kept + reach + 1);
    plan_dense(40);
  endfunction

  task automatic blocks_trigger_onchip(input trig_case_t tc);
    string what;
    longint unsigned depth;
    longint unsigned kept;
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    bit gone;
    logic [31:0] value;
    what = $sformatf("trigger %s, depth %s %0d", tc.aim, tc.depth, tc.back);
    blocks_trigger_plan(tc, BufferBlocks + 2, BufferBlocks, depth, kept, gone);
    $display("blocks %s: trigger record %0d in block %0d at byte %0d, PRETRIG_DEPTH %0d, kept block %0d%s", what,
             model_trig_index, model_trig_block, model_trig_pos, depth, kept, gone ? " (pre-trigger record gone)" : "");
    blocks_next_capture();
    apb_write(RegPretrigDepth, 32'(depth));
    plan_begin(32'h1 << CtrlMode);
    plan_run(40000);
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);
    blocks_scan(what);
    blocks_check_model(what, kept + BufferBlocks);
    blocks_check_end(what, kept, model_first[kept+BufferBlocks], 1'b1);
    apb_read(RegStatus, value);
    check(value[StatusTriggered], $sformatf("%s: STATUS 0x%08h after the freeze", what, value));
    expect_reg(RegTrigCount, 32'(model_trig_index), '1, {what, ": TRIG_COUNT"});
    expect_reg(RegTrigLine, 32'((model_trig_block * LinesPerBlock + longint'(model_trig_pos / 64)) % BufferLines), '1,
               {what, ": TRIG_LINE"});
    read_buffer(kept > 0, 1'b1, kept == 0, lines, first_seq, first_count);
    check(lines == BufferLines && first_seq == kept && first_count == model_first[kept],
          $sformatf("%s: the buffer holds %0d lines from block %0d (count %0d), expected %0d from block %0d (count %0d)",
                    what, lines, first_seq, first_count, BufferLines, kept, model_first[kept]));
    check(pd_dpi_dec_count(buf_dec, CountRecords) == model_first[kept+BufferBlocks] - model_first[kept],
          $sformatf("%s: the buffer holds %0d records, expected %0d", what, pd_dpi_dec_count(buf_dec, CountRecords),
                    model_first[kept+BufferBlocks] - model_first[kept]));
    check(pd_dpi_dec_count(buf_dec, CountTriggers) == 1,
          $sformatf("%s: %0d trigger records in the buffer", what, pd_dpi_dec_count(buf_dec, CountTriggers)));
    apb_write(RegPretrigDepth, 32'h0);
  endtask

  task automatic run_blocks_trigger();
    trig_case_t cases [$];
    string group;
    if (!$value$plusargs("group=%s", group)) group = "edge";
    check(NumSubch > 1, "the block-end tests need two subchannels");
    check(!codec_on, "the planned captures are raw");
    pd_dpi_dec_keep(mon_dec, 1);
    blocks_trigger_cases(group, cases);
    foreach (cases[i]) blocks_trigger_onchip(cases[i]);
    blocks_report({"trigger ", group});
    check(blk_inside > 0, "no block end inside a clock");
  endtask

  // the memory ring over AXI with small rings: stop mode with dense traffic of every kind, trigger mode
  // with the planned cases, and the fifo mode with software reading behind

  task automatic blocks_axi_stop_capture(input int capture, input longint unsigned size);
    string what;
    logic [31:0] records;
    what = $sformatf("axi stop %0d, %0d KiB", capture, size / 1024);
    blocks_next_capture();
    axi_bus(10, 10, 10, 2, 40);
    axi_program(axi_ring_at(20 + capture), size, 1'b0, 0);
    traffic = TrafficIdle;
    blocks_watch_begin();
    axi_begin(blocks_mixed_ctrl());
    blocks_mixed(40000, 1'b1);
    check(!dut.capturing, $sformatf("%s: capture still on after the traffic", what));
    blocks_mixed(100, 1'b0);
    boundary_disarm();
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);
    axi_wait_idle(40000);
    axi_report(what);
    blocks_scan(what);
    check(axi_mem.acked_bytes == size, $sformatf("%s: %0d bytes acknowledged in a ring of %0d", what,
                                                axi_mem.acked_bytes, size));
    expect_reg(RegWritePtr, 32'(AxiLap), '1, {what, ": WRITE_PTR after one lap"});
    expect_reg(RegLinesSent, 32'(size / 64), '1, {what, ": LINES_SENT"});
    axi_read_ring(0, size / 64, 1'b0, 1'b1);
    apb_read(RegRecords, records);
    check(records == 32'(pd_dpi_dec_count(axi_dec, CountRecords)),
          $sformatf("%s: RECORDS %0d, the memory ring holds %0d", what, records, pd_dpi_dec_count(axi_dec, CountRecords)));
    if (shadow.exists(size / 64)) begin
      check(records == 32'(blocks_field(size / BlockBytes, 16, 8)),
            $sformatf("%s: RECORDS %0d, the next block's sync record counts %0d", what, records,
                      blocks_field(size / BlockBytes, 16, 8)));
    end
    expect_reg(RegStatus, 32'h4, 32'h7, {what, ": STATUS"});
    boundary_sequencer();
  endtask

  task automatic run_blocks_axi_stop();
    check(NumSubch > 1 && Cfg.HasChecker && Cfg.HasAxiDrain, "the block-end tests need two subchannels, the checker and the drain");
    pd_dpi_dec_keep(mon_dec, 1);
    blocks_mixed_setup();
    for (int capture = 0; capture < 8; capture++) begin
      blocks_axi_stop_capture(capture, 64'd4096 * longint'(1 + capture % 5));
    end
    boundary_disarm();
    blocks_report("axi stop");
    check(blk_inside > 0, "no block end inside a clock");
  endtask

  task automatic blocks_trigger_axi(input trig_case_t tc, input int index);
    string what;
    longint unsigned depth;
    longint unsigned kept;
    longint unsigned reach;
    longint unsigned size;
    longint unsigned total;
    bit gone;
    logic [31:0] value;
    what = $sformatf("axi trigger %s, depth %s %0d", tc.aim, tc.depth, tc.back);
    size = 12 * 1024;
    reach = size / BlockBytes;
    if (reach > longint'(Cfg.BufferKiB) / 4) reach = longint'(Cfg.BufferKiB) / 4;
    blocks_trigger_plan(tc, reach + 5, reach, depth, kept, gone);
    $display("blocks %s: trigger record %0d in block %0d at byte %0d, PRETRIG_DEPTH %0d, kept block %0d%s", what,
             model_trig_index, model_trig_block, model_trig_pos, depth, kept, gone ? " (clamped)" : "");
    blocks_next_capture();
    axi_bus(10, 10, 10, 2, 40);
    axi_program(axi_ring_at(40 + index), size, 1'b0, 0);
    apb_write(RegPretrigDepth, 32'(depth));
    plan_begin(CtrlAxi | (32'h1 << CtrlMode));
    plan_run(40000);
    traffic = TrafficIdle;
    drain();
    finish_monitor(1'b0, 1'b1);
    axi_wait_idle(40000);
    axi_report(what);
    blocks_scan(what);
    blocks_check_model(what, kept + reach);
    apb_read(RegStatus, value);
    check(value[StatusTriggered] && value[StatusFrozen] && value[StatusDone] && !value[StatusCapturing],
          $sformatf("%s: STATUS 0x%08h after the freeze", what, value));
    apb_read(RegDrainStatus, value);
    check(value[DrainClamped] == gone && value[DrainWrapped] && !value[DrainError],
          $sformatf("%s: DRAIN_STATUS 0x%08h, clamped expected %0d", what, value, gone));
    expect_reg(RegTrigCount, 32'(model_trig_index), '1, {what, ": TRIG_COUNT"});
    expect_reg(RegRecords, 32'(model_first[kept+reach]), '1, {what, ": RECORDS"});
    total = axi_mem.acked_bytes / 64;
    check(total == LinesPerBlock * (kept + reach),
          $sformatf("%s: %0d lines acknowledged, expected blocks up to %0d", what, total, kept + reach - 1));
    axi_check_pointers();
    axi_read_ring(LinesPerBlock * kept, LinesPerBlock * reach, kept > 0, 1'b1);
    check(pd_dpi_dec_count(axi_dec, CountFirstSeq) == kept &&
            pd_dpi_dec_count(axi_dec, CountFirstCount) == model_first[kept] &&
            pd_dpi_dec_count(axi_dec, CountRecords) == model_first[kept+reach] - model_first[kept],
          $sformatf("%s: the memory ring holds block %0d on (count %0d) with %0d records, expected block %0d (count %0d) with %0d",
                    what, pd_dpi_dec_count(axi_dec, CountFirstSeq), pd_dpi_dec_count(axi_dec, CountFirstCount),
                    pd_dpi_dec_count(axi_dec, CountRecords), kept, model_first[kept],
                    model_first[kept+reach] - model_first[kept]));
    check(pd_dpi_dec_count(axi_dec, CountTriggers) == 1,
          $sformatf("%s: %0d trigger records in the memory ring", what, pd_dpi_dec_count(axi_dec, CountTriggers)));
    apb_write(RegPretrigDepth, 32'h0);
  endtask

  task automatic run_blocks_axi_trigger();
    trig_case_t cases [$];
    trig_case_t more [$];
    check(NumSubch > 1 && Cfg.HasAxiDrain, "the block-end tests need two subchannels and the drain");
    check(!codec_on, "the planned captures are raw");
    pd_dpi_dec_keep(mon_dec, 1);
    blocks_trigger_cases("edge", cases);
    blocks_trigger_cases("depth", more);
    foreach (more[i]) begin
      if (more[i].back < 3) cases.push_back(more[i]);
    end
    foreach (cases[i]) blocks_trigger_axi(cases[i], i);
    blocks_report("axi trigger");
    check(blk_inside > 0, "no block end inside a clock");
  endtask

  task automatic run_blocks_axi_fifo();
    logic [31:0] value;
    longint unsigned read_lines;
    int rounds;
    check(NumSubch > 1 && Cfg.HasChecker && Cfg.HasAxiDrain, "the block-end tests need two subchannels, the checker and the drain");
    pd_dpi_dec_keep(mon_dec, 1);
    blocks_mixed_setup();
    axi_bus(10, 10, 10, 2, 40);
    axi_program(axi_ring_at(30), 8 * 1024, 1'b1, 0);
    traffic = TrafficIdle;
    blocks_watch_begin();
    axi_begin(blocks_mixed_ctrl());
    axi_decode_begin(1'b1);
    read_lines = 0;
    for (int round = 0; round < 90; round++) begin
      blocks_mixed($urandom_range(300, 40), 1'b0);
      axi_fifo_read(read_lines);
    end
    // the ring is read on after the stop, because a full ring holds the packer and with it the end of capture
    boundary_disarm();
    traffic = TrafficIdle;
    ctrl_value &= ~32'h1;
    apb_write(RegCtrl, ctrl_value);
    rounds = 0;
    do begin
      axi_fifo_read(read_lines);
      repeat (20) @(posedge clk);
      apb_read(RegStatus, value);
      rounds++;
    end while (!value[StatusDone] && rounds < 1000);
    check(value[StatusDone] && !value[StatusCapturing], $sformatf("STATUS 0x%08h %0d reads after the stop", value, rounds));
    repeat (QuietClocks) @(posedge clk);
    finish_monitor(1'b0, 1'b0);
    rounds = 0;
    forever begin
      axi_fifo_read(read_lines);
      apb_read(RegDrainStatus, value);
      if (!value[DrainBusy] || rounds > 400) break;
      repeat (50) @(posedge clk);
      rounds++;
    end
    axi_fifo_read(read_lines);
    check(!value[DrainBusy], $sformatf("DRAIN_STATUS 0x%08h: still busy after the stop", value));
    axi_decode_finish(1'b0, 1'b0);
    axi_report("fifo");
    blocks_scan("axi fifo");
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    check(read_lines == axi_mem.acked_bytes / 64, $sformatf("%0d lines read, %0d acknowledged", read_lines,
                                                            axi_mem.acked_bytes / 64));
    check(pd_dpi_dec_count(axi_dec, CountRecords) == pd_dpi_dec_count(mon_dec, CountRecords),
          $sformatf("memory and monitor decode %0d and %0d records", pd_dpi_dec_count(axi_dec, CountRecords),
                    pd_dpi_dec_count(mon_dec, CountRecords)));
    blocks_report("axi fifo");
    check(blk_ends > 100 && blk_inside > 0, $sformatf("%0d block ends, %0d inside a clock", blk_ends, blk_inside));
  endtask

  // the drain's idle flush near a block end: the open line padded as the block's last line with 4 or 52
  // bytes left, before the last line, in a block's first line, after a block filled exactly, and flushes due
  // while the next bundle, whose first record opens the next block, reaches the packer

  task automatic run_blocks_flush();
    longint unsigned block;
    longint unsigned meet_blocks [$];
    int meet_delays [$];
    bit [1:0] lags;
    check(NumSubch > 1 && Cfg.HasAxiDrain, "the block-end tests need two subchannels and the drain");
    check(!codec_on, "the planned captures are raw");
    pd_dpi_dec_keep(mon_dec, 1);
    plan_timeout = 64;
    axi_bus(0, 0, 0, 2, 20);
    axi_program(axi_ring_at(50), 1024 * 1024, 1'b0, plan_timeout);
    model_reset();
    block = 1;
    plan_fill(block, BlockBytes - 4);
    plan_push('{kind: StepPause, bundle: '0, load: 1'b0, value: 0, trigger: 1'b0, delay: 0});
    block++;
    plan_fill(block, BlockBytes - 52);
    plan_push('{kind: StepPause, bundle: '0, load: 1'b0, value: 0, trigger: 1'b0, delay: 0});
    block++;
    plan_fill(block, BlockBytes - 64);
    plan_push('{kind: StepPause, bundle: '0, load: 1'b0, value: 0, trigger: 1'b0, delay: 0});
    plan_fill(block, BlockBytes - 4);
    block++;
    plan_fill(block, BlockBytes - 76);
    plan_push('{kind: StepPause, bundle: '0, load: 1'b0, value: 0, trigger: 1'b0, delay: 0});
    block++;
    plan_fill(block, SyncBytes + 3 * RawBytes);
    plan_push('{kind: StepPause, bundle: '0, load: 1'b0, value: 0, trigger: 1'b0, delay: 0});
    block++;
    plan_fill(block, BlockBytes - 16);
    plan_trigger(1'b0);
    plan_push('{kind: StepPause, bundle: '0, load: 1'b0, value: 0, trigger: 1'b0, delay: 0});
    // A flush that falls due while a bundle reaches the packer pads the open line at the next gap between
    // bundles, so each meeting block is followed by one that ends in a flush of its own at a planned place.
    for (int delay = -24; delay <= 4; delay++) begin
      block++;
      plan_fill(block, BlockBytes - 4);
      plan_push('{kind: StepMeet, bundle: '0, load: 1'b0, value: 0, trigger: 1'b0, delay: delay});
      meet_blocks.push_back(block);
      meet_delays.push_back(delay);
      block++;
      plan_fill(block, BlockBytes - 4);
      plan_push('{kind: StepPause, bundle: '0, load: 1'b0, value: 0, trigger: 1'b0, delay: 0});
    end
    plan_until_block(block + 1);
    plan_dense(20);
    plan_begin(CtrlAxi);
    plan_run(400000);
    traffic = TrafficIdle;
    axi_end();
    axi_report("flush");
    blocks_scan("flush");
    blocks_check_model("flush", model_block);
    axi_check_pointers();
    axi_check_sent(axi_mem.acked_bytes / 64);
    axi_read_ring(0, axi_mem.acked_bytes / 64, 1'b0, 1'b0);
    check(pd_dpi_dec_count(axi_dec, CountRecords) == pd_dpi_dec_count(mon_dec, CountRecords),
          "memory and monitor decode different numbers of records");
    // the meeting blocks: the last line closed by the pad ahead of the next bundle, or in the clock of its records
    lags = '0;
    foreach (meet_blocks[i]) begin
      longint unsigned b;
      longint lag;
      b = meet_blocks[i];
      lag = blocks_packed(b + 1, SyncBytes) - longint'(blk_close[b * LinesPerBlock + LinesPerBlock - 1]);
      $display("flush: resumed %0d clocks from the due flush, block %0d's last line closed in clock %0d, the next block's first record packed %0d clocks later",
               meet_delays[i], b, blk_close[b * LinesPerBlock + LinesPerBlock - 1], lag);
      lags[(lag <= 1) ? 0 : 1] = 1'b1;
    end
    check(lags[0] && lags[1], "the flush sweep did not reach both a pad ahead of the next bundle and a pad in its clock");
    blocks_report("flush");
  endtask

  // codec on, every record size at block ends, sync records with codec contexts, and every block decoded
  // from its own sync record alone; the on-chip ring wraps in trigger mode with no trigger and is read from
  // OLDEST_LINE

  task automatic run_blocks_codec_sync();
    blk_decoded_t full [$];
    longint unsigned lines;
    longint unsigned first_seq;
    longint unsigned first_count;
    longint unsigned last_block;
    int waited;
    check(NumSubch > 1 && Cfg.HasChecker && codec_on, "the codec block test needs two subchannels, the checker and the codec");
    pd_dpi_dec_keep(mon_dec, 1);
    blocks_mixed_setup();
    qual_on = 1'b1;
    qual_clear_filters();
    traffic = TrafficIdle;
    blocks_watch_begin();
    begin_capture(blocks_mixed_ctrl() | (32'h1 << CtrlMode));
    waited = 0;
    while (monitor_lines < 40 * LinesPerBlock && waited < 400) begin
      blocks_mixed(200, 1'b0);
      waited++;
    end
    for (int size = 1; size <= 13; size++) blocks_aim(AimSize, size, 8, 1'b1);
    for (int kind = 1; kind < 5; kind++) blocks_aim(AimKind, kind, 8, 1'b1);
    waited = 0;
    while (monitor_lines < 120 * LinesPerBlock && waited < 400) begin
      blocks_mixed(200, 1'b0);
      waited++;
    end
    boundary_disarm();
    end_capture();
    check_capture_registers();
    blocks_scan("codec sync");
    blocks_collect(mon_dec, full);
    blocks_decode_alone(full, 1'b0);
    read_buffer(1'b1, 1'b0, 1'b0, lines, first_seq, first_count);
    last_block = (monitor_lines + (open_line_used() ? 1 : 0) - 1) / LinesPerBlock;
    check(first_seq == last_block + 1 - BufferBlocks,
          $sformatf("the wrapped buffer starts at block %0d, the last block is %0d", first_seq, last_block));
    blocks_report("codec sync");
    check(blk_context_full + 1 >= blk_context_blocks,
          $sformatf("only %0d of %0d sync records carry a context for every subchannel", blk_context_full,
                    blk_context_blocks));
    for (int n = 1; n <= 13; n++) begin
      check(blk_last_size[n] > 0, $sformatf("no block ends with a record of %0d bytes", n));
    end
    for (int k = 0; k < 5; k++) begin
      check(blk_last_kind[k] + blk_next_kind[k] > 0, $sformatf("no %s record at a block end", blocks_kind_name(k)));
    end
  endtask
