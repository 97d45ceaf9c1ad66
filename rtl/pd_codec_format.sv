module pd_codec_format #(
    parameter pd_pkg::pd_cfg_t Cfg   = pd_pkg::PdDefaultCfg,
    parameter int unsigned     Subch = 0
) (
    input  pd_pkg::pd_codec_in_t  [pd_pkg::NumLanes+1:0] recs_i,
    input  logic                  [pd_pkg::NumLanes+1:0] marks_i,
    input  logic                  [pd_pkg::NumLanes+1:0] cmds_i,
    input  logic                  [pd_pkg::NumLanes+1:0] refs_i,
    input  pd_pkg::pd_rec_t                              gap_i,
    input  pd_pkg::pd_codec_run_t                        held_i,
    input  logic                                         close_i,
    input  pd_pkg::pd_itime_t                            held_itime_i,
    input  pd_pkg::pd_codec_ctx_t                        state_i,
    input  logic                                         force_i,
    output pd_pkg::pd_rec_t       [pd_pkg::NumLanes+1:0] recs_o,
    output pd_pkg::pd_codec_run_t                        held_o,
    output pd_pkg::pd_codec_ctx_t                        state_o,
    output logic                                         force_o,
    output logic                  [                 2:0] count_o,
    output logic                  [                 7:0] cmds_o,
    output logic                  [                 7:0] bytes_o
);

  import pd_pkg::*;

  // position 0 is the first member of the held run, 1 to NumLanes + 1 the bundle
  localparam int unsigned Records = NumLanes + 2;
  localparam int unsigned RecBits = CmdRecBytes * 8;
  localparam int unsigned CtxBits = CodecCtxBytes * 8;
  localparam pd_ts_t TsMask = (Cfg.TsWidth >= TsMaxWidth) ? '1 : ((pd_ts_t'(1) << Cfg.TsWidth) - 1);

  typedef enum logic [2:0] {
    KindNext = 3'd1,
    KindCol  = 3'd2,
    KindActN = 3'd3,
    KindActF = 3'd4,
    KindCmdS = 3'd5,
    KindCmdF = 3'd6,
    KindRun  = 3'd7
  } kind_e;

  typedef enum logic [1:0] {
    TimeRepeat = 2'd0,
    TimeShort  = 2'd1,
    TimeLong   = 2'd2,
    TimeAbs    = 2'd3
  } time_e;

  typedef enum logic [1:0] {
    RowOmitted = 2'd0,
    RowPresent = 2'd1,
    RowUnknown = 2'd2
  } row_e;

  typedef enum logic [1:0] {
    StepRank = 2'd0,
    StepBank = 2'd1,
    StepNone = 2'd2
  } step_e;

  function automatic logic is_column(logic [4:0] cmd);
    return cmd == CMD_RD || cmd == CMD_WR;
  endfunction

  // {ok, step} of a location against the one before it
  function automatic logic [2:0] step_from(pd_rank_t rank, pd_bank_t bank, pd_rank_t prev_rank,
                                           pd_bank_t prev_bank);
    if (rank == prev_rank && bank == prev_bank) begin
      return {1'b1, StepNone};
    end else if (rank == prev_rank + 1'b1 && prev_rank != '1 && bank == prev_bank) begin
      return {1'b1, StepRank};
    end else if (bank == prev_bank + 1'b1 && prev_bank != '1 && rank == prev_rank) begin
      return {1'b1, StepBank};
    end
    return {1'b0, 2'd0};
  endfunction

  // commands of the bundle; a gap only ever sits in its first slot
  logic [Records-1:0] is_cmd;
  logic [Records-1:0] is_ref;
  logic [Records-1:0] first_cmd;
  logic               gap_in;

  assign gap_in = recs_i[1].valid && recs_i[1].gap;

  always_comb begin
    is_cmd    = '0;
    is_ref    = '0;
    first_cmd = '0;
    for (int index = 1; index < Records; index++) begin
      is_cmd[index]    = cmds_i[index];
      is_ref[index]    = refs_i[index];
      first_cmd[index] = is_cmd[index] && !(index > 1 && is_cmd[index-1]);
    end
  end

  // Every command comes with its delta to the previous command of the
  // subchannel, the held run's last member included. The first command of
  // the bundle and a marked one (after a skid gap) may need an absolute time.
  logic [Records-1:0]       near;
  logic [Records-1:0][15:0] delta;
  logic [Records-1:0]       forced;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      near[index]  = recs_i[index].pair_near;
      delta[index] = recs_i[index].pair_delta;
      if (index > 1 && is_cmd[index-1]) begin
        forced[index] = marks_i[index];
      end else if (index > 0) begin
        forced[index] = force_i || gap_in || marks_i[index];
      end else begin
        forced[index] = marks_i[index];
      end
    end
  end

  // How each refresh steps from the command before it. Both the held run and
  // the record before are compared, and the first-command bit chooses after.
  logic [Records-1:0]      same_kind;
  logic [Records-1:0]      step_ok;
  logic [Records-1:0][1:0] step;
  logic [Records-1:0]      held_kind;
  logic [Records-1:0]      prev_kind;
  logic [Records-1:0][2:0] held_step;
  logic [Records-1:0][2:0] prev_step;

  always_comb begin
    same_kind = '0;
    step_ok   = '0;
    step      = '0;
    held_kind = '0;
    prev_kind = '0;
    held_step = '0;
    prev_step = '0;
    for (int index = 1; index < Records; index++) begin
      held_kind[index] = recs_i[index].cmd == held_i.cmd && recs_i[index].ap == held_i.ap &&
          recs_i[index].bg == held_i.bg;
      prev_kind[index] = recs_i[index].cmd == recs_i[index-1].cmd &&
          recs_i[index].ap == recs_i[index-1].ap && recs_i[index].bg == recs_i[index-1].bg;
      held_step[index] = step_from(recs_i[index].rank, recs_i[index].bank, held_i.last_rank,
                                   held_i.last_bank);
      prev_step[index] = step_from(recs_i[index].rank, recs_i[index].bank, recs_i[index-1].rank,
                                   recs_i[index-1].bank);
      if (first_cmd[index]) begin
        same_kind[index]              = held_kind[index];
        {step_ok[index], step[index]} = held_step[index];
      end else begin
        same_kind[index]              = prev_kind[index];
        {step_ok[index], step[index]} = prev_step[index];
      end
    end
  end

  // Runs: a refresh joins the open run when it repeats the run's command at
  // the run's spacing and step. The second member sets both, so a later
  // member only has to match the member before it. Only the held run can
  // reach its last member in a bundle, so the chain carries single bits and
  // the held run's room is compared against its count alone.
  logic [Records-1:0]      fits;
  logic [Records-1:0]      repeats;
  logic [Records-1:0]      room;
  logic [Records-1:0]      join_run;
  logic [Records-1:0]      from_held;
  logic [Records-1:0]      open;
  logic [Records-1:0][4:0] count;

  always_comb begin
    fits    = '0;
    repeats = '0;
    room    = '0;
    for (int index = 1; index < Records; index++) begin
      logic pattern;
      logic held_pattern;
      logic prev_pattern;
      held_pattern = held_i.count == 5'd1 ||
          (delta[index] == held_i.spacing && held_step[index][1:0] == held_i.step);
      prev_pattern = delta[index] == delta[index-1] && prev_step[index][1:0] == step[index-1];
      pattern      = first_cmd[index] ? held_pattern : prev_pattern;
      fits[index] = is_ref[index] && !forced[index] && near[index] && delta[index] != '0 &&
          same_kind[index] && step_ok[index];
      repeats[index] = fits[index] && pattern;
      room[index]    = held_i.count < 5'(RunMembers - index);
    end
  end

  always_comb begin
    logic run_open;
    logic run_single;
    logic run_held;
    join_run   = '0;
    from_held  = '0;
    open       = '0;
    run_open   = held_i.valid && !close_i && !gap_in;
    run_single = 1'b1;
    run_held   = held_i.valid;
    open[0]    = run_open;
    from_held[0] = held_i.valid;
    for (int index = 1; index < Records; index++) begin
      if (is_cmd[index]) begin
        join_run[index] = run_open &&
            (repeats[index] || (!first_cmd[index] && run_single && fits[index]));
        run_held   = run_held && join_run[index];
        run_single = is_ref[index] && !join_run[index];
        run_open   = is_ref[index] && (!run_held || room[index]);
      end
      from_held[index] = run_held;
      open[index]      = run_open;
    end
  end

  // members so far of the run that each command belongs to
  always_comb begin
    count    = '0;
    count[0] = held_i.valid ? held_i.count : 5'd0;
    for (int index = 1; index < Records; index++) begin
      logic [4:0] length;
      length = 5'd0;
      for (int start = 1; start < index; start++) begin
        logic joined;
        joined = !join_run[start];
        for (int member = start + 1; member <= index; member++) begin
          joined = joined && join_run[member];
        end
        if (joined) begin
          length = 5'(index - start + 1);
        end
      end
      if (is_cmd[index] && join_run[index]) begin
        count[index] = from_held[index] ? held_i.count + 5'(index) : length;
      end else if (is_ref[index]) begin
        count[index] = 5'd1;
      end
    end
  end

  // Where each run ends, and whether it is still open after the bundle, in
  // which case it is held and written later.
  logic [Records-1:0] keep;
  logic [Records-1:0] last_cmd;
  logic [Records-1:0] joined_next;

  always_comb begin
    keep        = '0;
    last_cmd    = '0;
    joined_next = '0;
    for (int index = Records - 1; index >= 0; index--) begin
      if (index == Records - 1) begin
        joined_next[index] = 1'b0;
      end else begin
        joined_next[index] = join_run[index+1];
      end
      if (index > 0) begin
        last_cmd[index] = is_cmd[index] && (index == Records - 1 || !recs_i[index+1].valid);
      end
      if (index == 0) begin
        keep[index] = held_i.valid && joined_next[index] && keep[index+1];
      end else if (last_cmd[index]) begin
        keep[index] = open[index] && !close_i;
      end else if (index < Records - 1) begin
        keep[index] = is_ref[index] && joined_next[index] && keep[index+1];
      end
    end
  end

  // The final members, spacing, step and close of the run that starts at
  // each position. The run's last member is picked by a one-hot select
  // formed from the joins at once, not by a chain along the bundle.
  logic      [Records-1:0][Records-1:0] run_end;
  logic      [Records-1:0][        4:0] members;
  logic      [Records-1:0]              multi;
  logic      [Records-1:0][       15:0] run_spacing;
  logic      [Records-1:0][        1:0] run_step;
  logic      [Records-1:0]              run_start;
  pd_itime_t [Records-1:0]              close_itime;

  always_comb begin
    run_end = '0;
    for (int index = 0; index < Records; index++) begin
      logic joined;
      joined = 1'b1;
      for (int member = index; member < Records; member++) begin
        run_end[index][member] = joined && (member == Records - 1 || !joined_next[member]);
        joined = joined && joined_next[member];
      end
    end
  end

  always_comb begin
    for (int index = Records - 1; index >= 0; index--) begin
      members[index]     = '0;
      close_itime[index] = '0;
      for (int member = index; member < Records; member++) begin
        if (run_end[index][member]) begin
          members[index]     = members[index] | count[member];
          close_itime[index] = close_itime[index] |
              (member == 0 ? held_itime_i : recs_i[member].itime);
        end
      end
      multi[index] = joined_next[index] || (index == 0 ? held_i.count > 5'd1 : join_run[index]);
      if (index == 0) begin
        run_start[index] = held_i.valid;
      end else begin
        run_start[index] = is_ref[index] && !join_run[index];
      end
      if (index == 0 && held_i.count > 5'd1) begin
        run_spacing[index] = held_i.spacing;
        run_step[index]    = held_i.step;
      end else if (index < Records - 1) begin
        run_spacing[index] = delta[index+1];
        run_step[index]    = step[index+1];
      end else begin
        run_spacing[index] = '0;
        run_step[index]    = '0;
      end
    end
  end

  // positions whose command is written in this bundle
  logic [Records-1:0] written;

  always_comb begin
    written[0] = held_i.valid && !keep[0];
    for (int index = 1; index < Records; index++) begin
      written[index] = is_cmd[index] && !keep[index];
    end
  end

  // Whether each command repeats the delta register, which holds the delta
  // of the last earlier command that set it. Every pair of deltas is compared
  // off the chain of joins, and only the choice of the setter follows it.
  logic [Records-1:0] present;
  logic [Records-1:0] sets_delta;
  logic [Records-1:0] repeats_delta;

  always_comb begin
    present[0] = held_i.valid;
    for (int index = 1; index < Records; index++) begin
      present[index] = is_cmd[index];
    end
    for (int index = 0; index < Records; index++) begin
      sets_delta[index] = present[index] && !join_run[index] && !forced[index] && near[index] &&
          delta[index] < 16'd256;
      repeats_delta[index] = delta[index] == 16'(state_i.delta);
      for (int earlier = 0; earlier < index; earlier++) begin
        if (sets_delta[earlier]) begin
          repeats_delta[index] = delta[index] == delta[earlier];
        end
      end
    end
  end

  // Whether each column command steps on by the column spacing. The last
  // column command ahead of it and the one ahead of that are picked from
  // the command bits, and every difference of columns is formed apart from
  // that choice, so no add follows the subtract that sets the spacing.
  logic [Records-1:0] is_col;
  logic [Records-1:0] col_next;

  always_comb begin
    is_col   = '0;
    col_next = '0;
    for (int index = 1; index < Records; index++) begin
      is_col[index] = present[index] && is_column(recs_i[index].cmd);
    end
    for (int index = 1; index < Records; index++) begin
      col_next[index] = recs_i[index].col == state_i.col + state_i.spacing;
      for (int last = 1; last < index; last++) begin
        pd_col_t spacing;
        spacing = recs_i[last].col - state_i.col;
        for (int prior = 1; prior < last; prior++) begin
          if (is_col[prior]) begin
            spacing = recs_i[last].col - recs_i[prior].col;
          end
        end
        if (is_col[last]) begin
          col_next[index] = pd_col_t'(recs_i[index].col - recs_i[last].col) == spacing;
        end
      end
    end
  end

  // Coding, in command order, with the state each command sees. Every
  // command of the bundle steps the state here, because a command kept in
  // the held run is followed only by others kept with it, so no record that
  // is written sees it. The state that is kept is chosen after.
  pd_codec_ctx_t [Records-1:0]              after;
  logic          [Records-1:0][RecBits-1:0] coded;
  logic          [Records-1:0][        4:0] coded_len;

  always_comb begin
    pd_codec_ctx_t state;
    state = state_i;
    for (int index = 0; index < Records; index++) begin
      logic                   column;
      logic                   write;
      logic                   omit;
      row_e                   row_form;
      logic                   next;
      pd_row_t                row_delta;
      logic                   row_near;
      time_e                  time_form;
      kind_e                  kind;
      logic    [        39:0] body;
      logic    [         2:0] body_len;
      logic    [         3:0] time_pos;
      logic    [        47:0] time_bytes;
      logic    [         2:0] time_len;
      logic    [ RecBits-1:0] data;
      logic    [LocWidth-1:0] loc;

      column = is_column(recs_i[index].cmd);
      write = recs_i[index].cmd == CMD_WR;
      loc = {recs_i[index].bank, recs_i[index].bg, recs_i[index].rank};
      omit      = recs_i[index].row_valid && recs_i[index].held_valid && recs_i[index].held_row == recs_i[index].field;
      row_form = omit ? RowOmitted : (recs_i[index].row_valid ? RowPresent : RowUnknown);
      next      = column && omit && state.col_loc == loc && state.col_write == write &&
          state.col_ap == recs_i[index].ap && col_next[index];
      row_delta = recs_i[index].field - state.act_row;
      row_near = row_delta[RowWidth-1:5] == '0 || row_delta[RowWidth-1:5] == '1;

      if (forced[index] || !near[index]) begin
        time_form = TimeAbs;
      end else if (repeats_delta[index]) begin
        time_form = TimeRepeat;
      end else if (delta[index] < 16'd256) begin
        time_form = TimeShort;
      end else begin
        time_form = TimeLong;
      end

      body = '0;
      if (column) begin
        kind     = next ? KindNext : KindCol;
        body     = 40'({row_form, write, recs_i[index].ap, loc, recs_i[index].col});
        body_len = next ? 3'd0 : 3'd3;
      end else if (recs_i[index].cmd == CMD_ACT) begin
        kind = row_near ? KindActN : KindActF;
        body     = row_near ? 40'({row_delta[5:0], recs_i[index].ap, loc}) : 40'({row_delta, recs_i[index].ap, loc});
        body_len = row_near ? 3'd2 : 3'd4;
      end else if (multi[index]) begin
        kind = KindRun;
        body = 40'({
          run_spacing[index],
          4'(members[index] - 5'd2),
          recs_i[index].bank,
          recs_i[index].bg,
          recs_i[index].rank,
          recs_i[index].ap,
          run_step[index],
          2'(recs_i[index].cmd - CMD_REFAB)
        });
        body_len = 3'd5;
      end else begin
        kind = recs_i[index].field == '0 ? KindCmdS : KindCmdF;
        body = 40'({
          recs_i[index].field,
          recs_i[index].bank,
          recs_i[index].bg,
          recs_i[index].rank,
          recs_i[index].ap,
          recs_i[index].cmd
        });
        body_len = recs_i[index].field == '0 ? 3'd2 : 3'd5;
      end

      time_pos = 4'd1 + 4'(body_len) + ((column && !next && row_form == RowPresent) ? 4'd3 : 4'd0);
      case (time_form)
        TimeRepeat: begin
          time_bytes = '0;
          time_len   = 3'd0;
        end
        TimeShort: begin
          time_bytes = 48'(delta[index][7:0]);
          time_len   = 3'd1;
        end
        TimeLong: begin
          time_bytes = 48'(delta[index]);
          time_len   = 3'd2;
        end
        default: begin
          time_bytes = recs_i[index].ts[47:0];
          time_len   = 3'd6;
        end
      endcase

      data = RecBits'({kind, time_form, pd_subch_t'(Subch)});
      for (int byte_index = 0; byte_index < 5; byte_index++) begin
        if (3'(byte_index) < body_len) begin
          data[8*(1+byte_index)+:8] = body[8*byte_index+:8];
        end
      end
      if (column && !next && row_form == RowPresent) begin
        data[8*4+:24] = 24'(recs_i[index].field);
      end
      for (int byte_index = 0; byte_index < 6; byte_index++) begin
        if (3'(byte_index) < time_len) begin
          data[8*(32'(time_pos)+byte_index)+:8] = time_bytes[8*byte_index+:8];
        end
      end
      coded[index]     = data;
      coded_len[index] = 5'(time_pos) + 5'(time_len);

      // state after the command
      if (present[index]) begin
        state.ts = (index == 0 ? held_i.last_ts : recs_i[index].ts) & TsMask;
        if (!join_run[index] && !forced[index] && near[index] && delta[index] < 16'd256) begin
          state.delta = delta[index][7:0];
        end
        if (column && index > 0) begin
          state.spacing   = recs_i[index].col - state.col;
          state.col       = recs_i[index].col;
          state.col_loc   = loc;
          state.col_write = write;
          state.col_ap    = recs_i[index].ap;
        end
        if (recs_i[index].cmd == CMD_ACT && index > 0) begin
          state.act_row = recs_i[index].field;
        end
      end
      after[index] = state;
    end
  end

  // the state after the last command written; members of a held run change nothing yet
  logic [Records-1:0] last_written;

  always_comb begin
    state_o = (written == '0) ? state_i : '0;
    for (int index = 0; index < Records; index++) begin
      last_written[index] = written[index] && (written >> (index + 1)) == '0;
      if (last_written[index]) begin
        state_o = state_o | after[index];
      end
    end
  end

  // a run record carries the state after its last member
  pd_codec_ctx_t [Records-1:0] run_after;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      run_after[index] = '0;
      for (int member = index; member < Records; member++) begin
        if (run_end[index][member]) begin
          run_after[index] = run_after[index] | after[member];
        end
      end
    end
  end

  // Drop the members behind the first one of each run and close the holes.
  // A run that ends in the bundle is placed at its last member. A held run
  // that ends before the bundle may already be passed by other sources in
  // the merger, so it takes the codec's bound instead.
  // Each record's slot is the count of records emitted ahead of it, formed
  // for every position at once rather than along the bundle.
  logic    [Records-1:0]      emit;
  logic    [Records-1:0][2:0] position;
  pd_rec_t [Records-1:0]      out;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      emit[index] = (written[index] && !join_run[index]) ||
          (index > 0 && recs_i[index].valid && recs_i[index].gap);
    end
    for (int index = 0; index < Records; index++) begin
      position[index] = 3'($countones(emit & ((Records'(1) << index) - Records'(1))));
    end
  end

  assign count_o = 3'($countones(emit));

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      out[index] = '0;
      if (index > 0 && recs_i[index].gap) begin
        out[index] = gap_i;
      end else begin
        out[index].valid = 1'b1;
        out[index].itime = run_start[index] ? close_itime[index] : recs_i[index].itime;
        out[index].ts    = run_start[index] ? run_after[index].ts : recs_i[index].ts;
        out[index].cls   = CLS_COMMAND;
        out[index].subch = pd_subch_t'(Subch);
        out[index].len   = 6'(coded_len[index]);
        out[index].data  = {CtxBits'(run_after[index]), coded[index]};
      end
    end
  end

  always_comb begin
    recs_o = '0;
    for (int slot = 0; slot < Records; slot++) begin
      for (int index = slot; index < Records; index++) begin
        if (emit[index] && position[index] == 3'(slot)) begin
          recs_o[slot] = recs_o[slot] | out[index];
        end
      end
    end
  end

  // the run that stays open, with the bundle's last command as its last member
  always_comb begin
    held_o = '0;
    for (int index = 0; index < Records; index++) begin
      if (run_start[index] && keep[index]) begin
        if (index == 0) begin
          held_o = held_i;
        end else begin
          held_o.cmd          = recs_i[index].cmd;
          held_o.ap           = recs_i[index].ap;
          held_o.rank         = recs_i[index].rank;
          held_o.bg           = recs_i[index].bg;
          held_o.bank         = recs_i[index].bank;
          held_o.first_near   = near[index];
          held_o.first_delta  = delta[index];
          held_o.first_forced = forced[index];
          held_o.first_ts     = recs_i[index].ts[47:0];
        end
        held_o.valid   = 1'b1;
        held_o.count   = members[index];
        held_o.spacing = run_spacing[index];
        held_o.step    = run_step[index];
      end
    end
    for (int index = 1; index < Records; index++) begin
      if (last_cmd[index] && keep[index]) begin
        held_o.last_itime = recs_i[index].itime;
        held_o.last_ts    = recs_i[index].ts;
        held_o.last_rank  = recs_i[index].rank;
        held_o.last_bank  = recs_i[index].bank;
      end
    end
  end

  // state that is not part of the context
  always_comb begin
    force_o = force_i || gap_in;
    cmds_o  = '0;
    bytes_o = '0;
    for (int index = 0; index < Records; index++) begin
      if (index > 0 && is_cmd[index]) begin
        force_o = 1'b0;
        cmds_o  = cmds_o + 1'b1;
      end
      if (emit[index] && !(index > 0 && recs_i[index].gap)) begin
        bytes_o = bytes_o + 8'(coded_len[index]);
      end
    end
  end

endmodule
