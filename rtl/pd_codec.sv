module pd_codec #(
    parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
    parameter int unsigned     Subch      = 0,
    parameter type             ureg_req_t = pd_pkg::pd_ureg_req_t
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   enable_i,
    input  logic                                   capture_i,
    input  logic                                   block_start_i,
    input  pd_pkg::pd_rec_t   [pd_pkg::NumLanes:0] in_recs_i,
    input  logic              [pd_pkg::NumLanes:0] in_marks_i,
    input  pd_pkg::pd_itime_t                      in_bound_i,
    output logic              [               2:0] in_take_o,
    output pd_pkg::pd_rec_t   [pd_pkg::NumLanes:0] out_recs_o,
    output pd_pkg::pd_itime_t                      out_bound_o,
    input  logic              [               2:0] out_take_i,
    input  ureg_req_t                              ureg_req_i,
    output logic              [              31:0] rdata_o
);

  import pd_pkg::*;

  localparam int unsigned Records = NumLanes + 1;
  localparam int unsigned CountWidth = $clog2(Records + 1);
  localparam int unsigned BanksPerRank = Cfg.NumBankGroups * Cfg.NumBanksPerGroup;
  localparam int unsigned Entries = Cfg.NumRanks * BanksPerRank;
  localparam int unsigned EntryWidth = $clog2(Entries);

  // raw record fields
  localparam int unsigned RowLsb = 18;
  localparam int unsigned ColLsb = 36;
  localparam int unsigned RowValidBit = 95;

  // counter words of the window
  localparam logic [6:0] CmdsBlock = 7'h21;
  localparam logic [6:0] BytesBlock = 7'h22;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [EntryWidth-1:0] entry_t;

  // flow: the first stage takes a whole bundle, the second codes it into the head
  logic   a_valid_q;
  logic   head_valid_q;
  count_t head_count_q;
  count_t consumed_q;
  logic   head_done;
  logic   head_free;
  logic   a_move;
  logic   accept;
  count_t in_count;

  assign head_done = head_valid_q && (consumed_q + count_t'(out_take_i) == head_count_q);
  assign head_free = !head_valid_q || head_done;
  assign a_move    = a_valid_q && head_free;
  assign accept    = enable_i && (!a_valid_q || head_free) && in_recs_i[0].valid;

  always_comb begin
    in_count = '0;
    for (int index = 0; index < Records; index++) begin
      if (in_recs_i[index].valid) begin
        in_count = count_t'(index + 1);
      end
    end
  end

  assign in_take_o = accept ? 3'(in_count) : '0;

  // fields of the arriving records
  pd_codec_in_t [Records-1:0] arriving;
  entry_t       [Records-1:0] entry;
  logic         [Records-1:0] entry_ok;
  logic         [Records-1:0] row_write;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      pd_codec_in_t parsed;
      parsed           = '0;
      parsed.valid     = in_recs_i[index].valid;
      parsed.gap       = in_recs_i[index].cls == CLS_GAP;
      parsed.itime     = in_recs_i[index].itime;
      parsed.ts        = in_recs_i[index].ts;
      parsed.cmd       = in_recs_i[index].data[4:0];
      parsed.ap        = in_recs_i[index].data[5];
      parsed.rank      = in_recs_i[index].data[12:9];
      parsed.bg        = in_recs_i[index].data[15:13];
      parsed.bank      = in_recs_i[index].data[17:16];
      parsed.field     = in_recs_i[index].data[RowLsb+:RowWidth];
      parsed.col       = in_recs_i[index].data[ColLsb+:ColWidth];
      parsed.row_valid = in_recs_i[index].data[RowValidBit];
      if (index > 0) begin
        {parsed.pair_near, parsed.pair_delta} = codec_delta(
          in_recs_i[index].itime,
          in_recs_i[index-1].itime,
          in_recs_i[index].ts,
          in_recs_i[index-1].ts,
          Cfg.TsWidth
        );
      end
      arriving[index] = parsed;

      entry_ok[index] = 32'(parsed.rank) < Cfg.NumRanks &&
          32'(parsed.bg) < Cfg.NumBankGroups && 32'(parsed.bank) < Cfg.NumBanksPerGroup;
      entry[index] = entry_t'(32'(parsed.rank) * BanksPerRank +
                              32'(parsed.bg) * Cfg.NumBanksPerGroup + 32'(parsed.bank));
      row_write[index] = in_recs_i[index].valid && !parsed.gap && entry_ok[index] &&
          (parsed.cmd == CMD_ACT ||
           ((parsed.cmd == CMD_RD || parsed.cmd == CMD_WR) && parsed.row_valid));
    end
  end

  // Rows that a decoder holds, one entry per bank, in flip-flops: every
  // bundle reads five entries and writes up to five.
  logic    [Entries-1:0] held_valid_q;
  pd_row_t [Entries-1:0] held_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
    end else begin
      if (!capture_i || block_start_i) begin
        held_valid_q <= '0;
      end
      if (accept && capture_i) begin
        for (int index = 0; index < Records; index++) begin
          if (row_write[index]) begin
            held_valid_q[entry[index]] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int index = 0; index < Records; index++) begin
        if (row_write[index]) begin
          held_row_q[entry[index]] <= arriving[index].field;
        end
      end
    end
  end

  // the rows the table held, then the writes of earlier records of the bundle
  pd_codec_in_t [Records-1:0] looked_up;

  always_comb begin
    for (int index = 0; index < Records; index++) begin
      looked_up[index]            = arriving[index];
      looked_up[index].held_valid = entry_ok[index] && held_valid_q[entry[index]];
      looked_up[index].held_row   = held_row_q[entry[index]];
      for (int prior = 0; prior < index; prior++) begin
        if (row_write[prior] && entry[prior] == entry[index]) begin
          looked_up[index].held_valid = 1'b1;
          looked_up[index].held_row   = arriving[prior].field;
        end
      end
    end
  end

  // first stage
  pd_codec_in_t [Records-1:0] a_recs_q;
  logic         [Records-1:0] a_marks_q;
  pd_rec_t                    a_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (!enable_i) begin
      a_valid_q <= 1'b0;
    end else if (accept) begin
      a_valid_q <= 1'b1;
    end else if (a_move) begin
      a_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a_recs_q  <= looked_up;
      a_marks_q <= in_marks_i;
      a_gap_q   <= in_recs_i[0];
    end
  end

  // codec state
  pd_codec_ctx_t               state_q;
  pd_itime_t                   itime_q;
  logic                        force_q;
  pd_codec_ctx_t               state_next;
  pd_itime_t                   itime_next;
  logic                        force_next;
  pd_rec_t       [Records-1:0] coded;
  logic          [        7:0] cmds;
  logic          [        7:0] bytes;

  pd_codec_format #(
      .Cfg  (Cfg),
      .Subch(Subch)
  ) u_format (
      .recs_i (a_recs_q),
      .marks_i(a_marks_q),
      .gap_i  (a_gap_q),
      .state_i(state_q),
      .itime_i(itime_q),
      .force_i(force_q),
      .recs_o (coded),
      .state_o(state_next),
      .itime_o(itime_next),
      .force_o(force_next),
      .cmds_o (cmds),
      .bytes_o(bytes)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      itime_q <= '0;
      force_q <= 1'b1;
    end else if (!capture_i) begin
      state_q <= '0;
      itime_q <= '0;
      force_q <= 1'b1;
    end else if (a_move) begin
      state_q <= state_next;
      itime_q <= itime_next;
      force_q <= force_next;
    end
  end

  // head bundle, read by the merger from the first record not yet taken
  pd_rec_t [Records-1:0] head_recs_q;
  count_t                coded_count;

  always_comb begin
    coded_count = '0;
    for (int index = 0; index < Records; index++) begin
      if (coded[index].valid) begin
        coded_count = count_t'(index + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_count_q <= '0;
      consumed_q   <= '0;
    end else if (!enable_i) begin
      head_valid_q <= 1'b0;
      head_count_q <= '0;
      consumed_q   <= '0;
    end else if (head_free) begin
      head_valid_q <= a_valid_q;
      head_count_q <= a_valid_q ? coded_count : '0;
      consumed_q   <= '0;
    end else begin
      consumed_q <= consumed_q + count_t'(out_take_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_move) begin
      head_recs_q <= coded;
    end
  end

  always_comb begin
    out_recs_o = '0;
    for (int slot = 0; slot < Records; slot++) begin
      for (int index = slot; index < Records; index++) begin
        if (head_valid_q && count_t'(index - slot) == consumed_q) begin
          out_recs_o[slot] = head_recs_q[index];
        end
      end
    end
  end

  // bound on everything behind the head, the first stage included
  always_comb begin
    if (a_valid_q) begin
      out_bound_o = a_recs_q[0].itime;
    end else if (in_recs_i[0].valid) begin
      out_bound_o = in_recs_i[0].itime;
    end else begin
      out_bound_o = in_bound_i;
    end
  end

  // counters
  logic [ 7:0] cmds_inc_q;
  logic [ 7:0] bytes_inc_q;
  logic [31:0] cmds_count;
  logic [31:0] bytes_count;
  logic        cmds_sel;
  logic        bytes_sel;

  // The byte count is summed from the head register, a clock later, to keep
  // the sum off the coding path.
  logic        head_new_q;
  logic [ 7:0] head_bytes;

  always_comb begin
    head_bytes = '0;
    for (int index = 0; index < Records; index++) begin
      if (head_recs_q[index].valid && head_recs_q[index].cls == CLS_COMMAND) begin
        head_bytes = head_bytes + 8'(head_recs_q[index].len);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmds_inc_q  <= '0;
      bytes_inc_q <= '0;
      head_new_q  <= 1'b0;
    end else begin
      cmds_inc_q  <= (a_move && capture_i) ? cmds : '0;
      head_new_q  <= a_move && capture_i;
      bytes_inc_q <= head_new_q ? head_bytes : '0;
    end
  end

  assign cmds_sel  = ureg_req_i.addr[9:3] == CmdsBlock && ureg_req_i.addr[2:0] == 3'(Subch);
  assign bytes_sel = ureg_req_i.addr[9:3] == BytesBlock && ureg_req_i.addr[2:0] == 3'(Subch);

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (8)
  ) u_cmds (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(ureg_req_i.write && cmds_sel),
      .inc_i  (cmds_inc_q),
      .count_o(cmds_count)
  );

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (8)
  ) u_bytes (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(ureg_req_i.write && bytes_sel),
      .inc_i  (bytes_inc_q),
      .count_o(bytes_count)
  );

  assign rdata_o = cmds_sel ? cmds_count : (bytes_sel ? bytes_count : '0);

  // the raw records' subchannel, length and timestamp are known already
  logic unused;
  assign unused = ^{ureg_req_i.read, ureg_req_i.wdata, in_recs_i, bytes};

`ifndef SYNTHESIS
  initial begin
    assert (Entries <= MaxRanks * MaxBankGroups * MaxBanks);
    assert (CmdRecBytes + CodecCtxBytes <= MaxRecBytes);
  end

  ap_take_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(consumed_q) + 32'(out_take_i) <= (head_valid_q ? 32'(head_count_q) : 0));

  ap_head_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> head_count_q != '0 && consumed_q < head_count_q);

  ap_in_taken_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_take_o != '0 |-> 32'(in_take_o) == 32'(in_count));

  ap_coded_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_move |-> coded_count != '0 && coded[0].len != '0 && coded[0].len <= 6'(CmdRecBytes));

  ap_bound_not_above_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> out_bound_o >= head_recs_q[head_count_q-1].itime);

  for (genvar index = 1; index < Records; index++) begin : g_checks
    ap_out_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_recs_o[index].valid |-> out_recs_o[index-1].valid);

    ap_out_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_recs_o[index].valid |-> out_recs_o[index].itime >= out_recs_o[index-1].itime);

    ap_coded_short :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_move && coded[index].valid && coded[index].cls == CLS_COMMAND |-> coded[index].len <= 6'd13);
  end
`endif

endmodule
