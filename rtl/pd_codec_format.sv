module pd_codec_format #(
    parameter pd_pkg::pd_cfg_t Cfg   = pd_pkg::PdDefaultCfg,
    parameter int unsigned     Subch = 0
) (
    input  pd_pkg::pd_codec_in_t  [pd_pkg::NumLanes:0] recs_i,
    input  logic                  [pd_pkg::NumLanes:0] marks_i,
    input  pd_pkg::pd_rec_t                            gap_i,
    input  pd_pkg::pd_codec_ctx_t                      state_i,
    input  pd_pkg::pd_itime_t                          itime_i,
    input  logic                                       force_i,
    output pd_pkg::pd_rec_t       [pd_pkg::NumLanes:0] recs_o,
    output pd_pkg::pd_codec_ctx_t                      state_o,
    output pd_pkg::pd_itime_t                          itime_o,
    output logic                                       force_o,
    output logic                  [               7:0] cmds_o,
    output logic                  [               7:0] bytes_o
);

  import pd_pkg::*;

  localparam int unsigned Records = NumLanes + 1;
  localparam int unsigned RecBits = CmdRecBytes * 8;
  localparam int unsigned CtxBits = CodecCtxBytes * 8;
  localparam int unsigned MaxRun = 15;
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

  function automatic logic is_column(logic [4:0] cmd);
    return cmd == CMD_RD || cmd == CMD_WR;
  endfunction

  function automatic logic is_refresh(logic [4:0] cmd, pd_row_t field);
    return cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB} && field == '0;
  endfunction

  // command slots; a gap only ever sits in slot 0
  logic [Records-1:0] is_cmd;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      is_cmd[index] = recs_i[index].valid && !recs_i[index].gap;
    end
  end

  // delta to the previous command of the subchannel, and the commands that
  // need an absolute time (a marked one follows a skid gap)
  logic [Records-1:0]       near;
  logic [Records-1:0][15:0] delta;
  logic [Records-1:0]       forced;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      if (index > 0 && is_cmd[index-1]) begin
        near[index]   = recs_i[index].pair_near;
        delta[index]  = recs_i[index].pair_delta;
        forced[index] = marks_i[index];
      end else begin
        {near[index], delta[index]} =
            codec_delta(recs_i[index].itime, itime_i, recs_i[index].ts, state_i.ts, Cfg.TsWidth);
        forced[index] = force_i || recs_i[0].gap || marks_i[index];
      end
    end
  end

  // refresh runs inside the bundle
  logic [Records-1:0]      cont;
  logic [Records-1:0]      bank_step;
  logic [Records-1:0][4:0] span;

  always_comb begin
    cont      = '0;
    bank_step = '0;
    span      = '0;
    for (int index = 1; index < Records; index++) begin
      logic pair;
      logic rank_next;
      logic bank_next;
      rank_next = recs_i[index].rank == recs_i[index-1].rank + 1'b1 && recs_i[index-1].rank != '1 && recs_i[index].bank == recs_i[index-1].bank;
      bank_next = recs_i[index].bank == recs_i[index-1].bank + 1'b1 && recs_i[index-1].bank != '1 && recs_i[index].rank == recs_i[index-1].rank;
      pair = is_cmd[index] && is_cmd[index-1] && !forced[index] &&
          is_refresh(recs_i[index].cmd, recs_i[index].field) && is_refresh(recs_i[index-1].cmd, recs_i[index-1].field) &&
          recs_i[index].cmd == recs_i[index-1].cmd && recs_i[index].ap == recs_i[index-1].ap &&
          recs_i[index].bg == recs_i[index-1].bg && near[index] && delta[index] != '0 &&
          delta[index] <= 16'(MaxRun) && (rank_next || bank_next);
      bank_step[index] = bank_next;
      if (cont[index-1]) begin
        cont[index] = pair && delta[index] == delta[index-1] &&
            bank_next == bank_step[index-1] &&
            5'(span[index-1]) + 5'(delta[index]) <= 5'(MaxRun);
      end else begin
        cont[index] = pair;
      end
      span[index] = cont[index] ? (cont[index-1] ? span[index-1] : 5'd0) + 5'(delta[index]) : 5'd0;
    end
  end

  // members of the run that starts at each slot
  logic [Records-1:0][2:0] members;
  logic [Records-1:0][3:0] run_spacing;
  logic [Records-1:0]      run_bank;

  always_comb begin
    members[Records-1]     = 3'd1;
    run_spacing[Records-1] = '0;
    run_bank[Records-1]    = 1'b0;
    for (int index = Records - 2; index >= 0; index--) begin
      run_spacing[index] = 4'(delta[index+1]);
      run_bank[index]    = bank_step[index+1];
      if (cont[index+1]) begin
        members[index] = members[index+1] + 1'b1;
      end else begin
        members[index] = 3'd1;
      end
    end
  end

  // coding, in command order, with the state each command sees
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
          state.col_ap == recs_i[index].ap && recs_i[index].col == state.col + state.spacing;
      row_delta = recs_i[index].field - state.act_row;
      row_near = row_delta[RowWidth-1:5] == '0 || row_delta[RowWidth-1:5] == '1;

      if (forced[index] || !near[index]) begin
        time_form = TimeAbs;
      end else if (delta[index] == 16'(state.delta)) begin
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
      end else if (members[index] > 3'd1) begin
        kind = KindRun;
        body = 40'({
          run_spacing[index],
          4'(members[index] - 3'd2),
          recs_i[index].bank,
          recs_i[index].bg,
          recs_i[index].rank,
          recs_i[index].ap,
          run_bank[index],
          2'(recs_i[index].cmd - CMD_REFAB)
        });
        body_len = 3'd3;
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
      if (is_cmd[index]) begin
        state.ts = recs_i[index].ts & TsMask;
        if (!cont[index] && !forced[index] && near[index] && delta[index] < 16'd256) begin
          state.delta = delta[index][7:0];
        end
        if (column) begin
          state.spacing   = recs_i[index].col - state.col;
          state.col       = recs_i[index].col;
          state.col_loc   = loc;
          state.col_write = write;
          state.col_ap    = recs_i[index].ap;
        end
        if (recs_i[index].cmd == CMD_ACT) begin
          state.act_row = recs_i[index].field;
        end
      end
      after[index] = state;
    end
    state_o = state;
  end

  // a run record carries the state after its last member
  pd_codec_ctx_t [Records-1:0] run_after;

  always_comb begin
    run_after[Records-1] = after[Records-1];
    for (int index = Records - 2; index >= 0; index--) begin
      run_after[index] = cont[index+1] ? run_after[index+1] : after[index];
    end
  end

  // drop the run members behind their first one and close the holes
  logic [Records-1:0] emit;

  always_comb begin
    logic [2:0] position;
    recs_o   = '0;
    position = '0;
    for (int index = 0; index < Records; index++) begin
      pd_rec_t out;
      emit[index] = recs_i[index].valid && (recs_i[index].gap || !cont[index]);
      out         = '0;
      if (recs_i[index].gap) begin
        out = gap_i;
      end else begin
        out.valid = 1'b1;
        out.itime = recs_i[index].itime;
        out.ts    = recs_i[index].ts;
        out.cls   = CLS_COMMAND;
        out.subch = pd_subch_t'(Subch);
        out.len   = 6'(coded_len[index]);
        out.data  = {CtxBits'(run_after[index]), coded[index]};
      end
      if (emit[index]) begin
        for (int slot = 0; slot <= index; slot++) begin
          if (position == 3'(slot)) begin
            recs_o[slot] = out;
          end
        end
        position = position + 1'b1;
      end
    end
  end

  // state that is not part of the context
  always_comb begin
    itime_o = itime_i;
    force_o = force_i || recs_i[0].gap;
    cmds_o  = '0;
    bytes_o = '0;
    for (int index = 0; index < Records; index++) begin
      if (is_cmd[index]) begin
        itime_o = recs_i[index].itime;
        force_o = 1'b0;
        cmds_o  = cmds_o + 1'b1;
        if (!cont[index]) begin
          bytes_o = bytes_o + 8'(coded_len[index]);
        end
      end
    end
  end

endmodule
