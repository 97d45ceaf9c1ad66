module pd_trace_buffer #(
  parameter  pd_pkg::pd_cfg_t Cfg           = pd_pkg::PdDefaultCfg,
  localparam int unsigned     LinesPerClock = pd_pkg::lines_per_clock(Cfg.NumSubch)
) (
  input  logic                                         clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                         rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  pd_pkg::pd_ctrl_t                             ctrl_i,
  input  logic             [                     23:0] pretrig_depth_i,
  input  logic                                         fifo_mode_i,
  input  logic             [                     17:0] ring_blocks_i,
  input  pd_pkg::pd_line_t [       LinesPerClock-1:0] lines_i,
  input  pd_pkg::pd_line_t                             open_line_i,
  input  logic             [                      5:0] line_pos_i,
  input  logic             [                     31:0] block_seq_i,
  input  logic                                         block_start_i,
  input  logic             [                     31:0] block_count_i,
  input  logic                                         block_end_i,
  input  logic                                         trigger_i,
  input  logic             [                     31:0] trigger_count_i,
  input  logic             [                      5:0] trigger_pos_i,
  input  logic             [                     31:0] records_i,
  input  logic                                         drain_hold_i,
  output logic                                         start_o,
  output logic                                         capturing_o,
  output logic                                         intake_o,
  output logic                                         ending_o,
  output logic                                         trigger_settled_o,
  output logic                                         discard_o,
  input  logic                                         rd_req_i,
  input  logic             [                     19:0] rd_line_i,
  output logic                                         rd_ack_o,
  output logic             [                    511:0] rd_data_o,
  output logic                                         triggered_o,
  output logic                                         done_o,
  output logic                                         wrapped_o,
  output logic                                         frozen_o,
  output logic                                         open_dirty_o,
  output logic                                         clamped_o,
  output logic             [                     19:0] write_line_o,
  output logic             [                     19:0] oldest_line_o,
  output logic             [                     19:0] trig_line_o,
  output logic             [                     31:0] trig_count_o,
  output logic                                         trigger_event_o,
  output logic                                         done_event_o,
  input  logic                                         stage_req_i,
  input  logic             [                     19:0] stage_line_i,
  output logic                                         stage_grant_o,
  output logic             [                    511:0] stage_data_o
);

  import pd_pkg::*;

  localparam int unsigned NumLines = Cfg.BufferKiB * 1024 / LineBytes;
  localparam int unsigned LineIndexWidth = $clog2(NumLines);
  localparam int unsigned BankWidth = $clog2(BufferBanks);
  localparam int unsigned BankDepth = NumLines / BufferBanks;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned NumWrites = LinesPerClock + 1;
  localparam int unsigned LinePosWidth = $clog2(LinesPerBlock);

  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  typedef struct packed {
    logic                valid;
    line_index_t         line;
    logic [LineBits-1:0] data;
  } write_t;

  // capture control and pointers

  logic [1:0] closed;
  logic write_enable;

  always_comb begin
    closed = '0;
    for (int unsigned line = 0; line < LinesPerClock; line++) begin
      closed += 2'(lines_i[line].valid);
    end
  end

  pd_trace_ring #(
    .Cfg(Cfg)
  ) u_ring (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .capture_i        (ctrl_i.capture),
    .trigger_mode_i   (ctrl_i.mode),
    .axi_mode_i       (ctrl_i.axi_mode),
    .fifo_mode_i      (fifo_mode_i),
    .ring_blocks_i    (ring_blocks_i),
    .pretrig_depth_i  (pretrig_depth_i),
    .closed_i         (closed),
    .open_valid_i     (open_line_i.valid),
    .line_pos_i       (line_pos_i),
    .block_seq_i      (block_seq_i),
    .block_start_i    (block_start_i),
    .block_count_i    (block_count_i),
    .block_end_i      (block_end_i),
    .trigger_i        (trigger_i),
    .trigger_count_i  (trigger_count_i),
    .trigger_pos_i    (trigger_pos_i),
    .records_i        (records_i),
    .drain_hold_i     (drain_hold_i),
    .start_o          (start_o),
    .capturing_o      (capturing_o),
    .intake_o         (intake_o),
    .ending_o         (ending_o),
    .write_enable_o   (write_enable),
    .discard_o        (discard_o),
    .trigger_settled_o(trigger_settled_o),
    .triggered_o      (triggered_o),
    .done_o           (done_o),
    .wrapped_o        (wrapped_o),
    .frozen_o         (frozen_o),
    .open_dirty_o     (open_dirty_o),
    .clamped_o        (clamped_o),
    .write_line_o     (write_line_o),
    .oldest_line_o    (oldest_line_o),
    .trig_line_o      (trig_line_o),
    .trig_count_o     (trig_count_o),
    .trigger_event_o  (trigger_event_o),
    .done_event_o     (done_event_o)
  );

  // The closed lines and the open line of a clock are consecutive lines of
  // one block, so they fall in different banks, and only the line in the
  // block needs stepping.

  write_t [NumWrites-1:0] packer_write;
  logic [LineIndexWidth-LinePosWidth-1:0] block_index;

  assign block_index = block_seq_i[LineIndexWidth-LinePosWidth-1:0];

  always_comb begin
    for (int unsigned line = 0; line < LinesPerClock; line++) begin
      packer_write[line].valid = write_enable && lines_i[line].valid;
      packer_write[line].line  = {block_index, line_pos_i + LinePosWidth'(line)};
      packer_write[line].data  = lines_i[line].data;
    end
    packer_write[LinesPerClock].valid = write_enable && open_line_i.valid;
    packer_write[LinesPerClock].line  = {block_index, line_pos_i + LinePosWidth'(closed)};
    packer_write[LinesPerClock].data  = open_line_i.data;
  end

  // A write that loses its bank to a read retry waits here for one clock.
  // Its bank is free in the next clock, because the packer writes a bank in
  // consecutive clocks only for the same line, and that write replaces it.
  logic pending_valid_q;
  line_index_t pending_line_q;
  logic [LineBits-1:0] pending_data_q;

  // line readout

  typedef enum logic [1:0] {
    ReadIdle,
    ReadRetry,
    ReadAck
  } read_e;

  read_e read_q;
  line_index_t read_line_q;
  line_index_t read_line;
  bank_t read_bank;
  bank_t ack_bank_q;
  logic [LineBits-1:0] hold_q;

  logic [BufferBanks-1:0] packer_hit;
  logic [BufferBanks-1:0] pending_hit;
  logic [BufferBanks-1:0] bank_read;
  logic [BufferBanks-1:0] bank_write;
  line_index_t [BufferBanks-1:0] bank_line;
  logic [BufferBanks-1:0][LineBits-1:0] bank_data;
  logic [BufferBanks-1:0][LineBits-1:0] bank_rdata;
  logic read_busy;
  logic read_issue;
  logic defer;

  always_comb begin
    for (int unsigned bank = 0; bank < BufferBanks; bank++) begin
      packer_hit[bank] = 1'b0;
      bank_line[bank]  = pending_line_q;
      bank_data[bank]  = pending_data_q;
      for (int unsigned write = 0; write < NumWrites; write++) begin
        if (packer_write[write].valid && packer_write[write].line[BankWidth-1:0] == bank_t'(bank)) begin
          packer_hit[bank] = 1'b1;
          bank_line[bank]  = packer_write[write].line;
          bank_data[bank]  = packer_write[write].data;
        end
      end
      pending_hit[bank] = pending_valid_q && pending_line_q[BankWidth-1:0] == bank_t'(bank) &&
          !packer_hit[bank];
    end
  end

  assign read_line  = (read_q == ReadIdle) ? rd_line_i[LineIndexWidth-1:0] : read_line_q;
  assign read_bank  = read_line[BankWidth-1:0];
  assign read_busy  = packer_hit[read_bank] || pending_hit[read_bank];
  assign read_issue = (read_q == ReadIdle && rd_req_i && !read_busy) || read_q == ReadRetry;
  assign defer      = read_q == ReadRetry && packer_hit[read_bank];

  always_comb begin
    for (int unsigned bank = 0; bank < BufferBanks; bank++) begin
      bank_read[bank]  = read_issue && read_bank == bank_t'(bank);
      bank_write[bank] = (packer_hit[bank] || pending_hit[bank]) && !bank_read[bank];
    end
  end

  // drain reads of staged lines, in banks that nothing else uses this clock
  line_index_t stage_line;
  bank_t stage_bank;
  bank_t stage_bank_q;
  logic stage_grant;
  logic [BufferBanks-1:0] bank_stage;

  assign stage_line = stage_line_i[LineIndexWidth-1:0];
  assign stage_bank = stage_line[BankWidth-1:0];
  assign stage_grant = stage_req_i && !packer_hit[stage_bank] && !pending_hit[stage_bank] &&
      !bank_read[stage_bank];

  always_comb begin
    for (int unsigned bank = 0; bank < BufferBanks; bank++) begin
      bank_stage[bank] = stage_grant && stage_bank == bank_t'(bank);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_bank_q <= '0;
    end else if (stage_grant) begin
      stage_bank_q <= stage_bank;
    end
  end

  assign stage_grant_o = stage_grant;
  assign stage_data_o  = bank_rdata[stage_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= ReadIdle;
      read_line_q <= '0;
      ack_bank_q  <= '0;
    end else begin
      case (read_q)
        ReadIdle: begin
          if (rd_req_i) begin
            read_q      <= read_issue ? ReadAck : ReadRetry;
            read_line_q <= read_line;
            ack_bank_q  <= read_bank;
          end
        end
        ReadRetry: begin
          read_q <= ReadAck;
        end
        default: begin
          read_q <= ReadIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= defer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (defer) begin
      pending_line_q <= bank_line[read_bank];
      pending_data_q <= bank_data[read_bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (read_q == ReadAck) begin
      hold_q <= bank_rdata[ack_bank_q];
    end
  end

  assign rd_ack_o  = read_q == ReadAck;
  assign rd_data_o = hold_q;

  // line numbers wrap at the buffer size; only capture and mode are read from CTRL
  logic unused_inputs;
  assign unused_inputs = ^{rd_line_i[19:LineIndexWidth], stage_line_i[19:LineIndexWidth], ctrl_i};

  // banks

  for (genvar bank = 0; bank < BufferBanks; bank++) begin : g_bank
    bank_addr_t address;

    always_comb begin
      if (bank_read[bank]) begin
        address = read_line[LineIndexWidth-1:BankWidth];
      end else if (bank_stage[bank]) begin
        address = stage_line[LineIndexWidth-1:BankWidth];
      end else begin
        address = bank_line[bank][LineIndexWidth-1:BankWidth];
      end
    end

    pd_sram_1p #(
      .Depth(BankDepth),
      .Width(LineBits)
    ) u_sram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bank_read[bank] || bank_write[bank] || bank_stage[bank]),
      .we_i   (bank_write[bank]),
      .addr_i (address),
      .wdata_i(bank_data[bank]),
      .rdata_o(bank_rdata[bank])
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (LinesPerClock >= 2 && LinesPerClock <= 3);
    assert (NumLines % BufferBanks == 0);
  end

  // the packer's writes of one clock never share a bank
  for (genvar first = 0; first < NumWrites; first++) begin : g_bank_check
    for (genvar second = first + 1; second < NumWrites; second++) begin : g_pair
      ap_writes_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        packer_write[first].valid && packer_write[second].valid |->
          packer_write[first].line[BankWidth-1:0] != packer_write[second].line[BankWidth-1:0])
      else
        $error(
          "pd_trace_buffer: writes %0d and %0d meet in bank %0d",
          first,
          second,
          packer_write[first].line[BankWidth-1:0]
        );
    end
  end

  ap_pending_same_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_valid_q && packer_hit[pending_line_q[BankWidth-1:0]] |->
      bank_line[pending_line_q[BankWidth-1:0]] == pending_line_q)
  else $error("pd_trace_buffer: waiting write meets another line of its bank");

  ap_pending_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_valid_q |=> !pending_valid_q)
  else $error("pd_trace_buffer: waiting write held a second clock");

  ap_defer_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) defer |-> !pending_valid_q)
  else $error("pd_trace_buffer: second write waits while one is waiting");

  ap_write_while_capturing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(bank_write & ~pending_hit) |-> write_enable && capturing_o && !discard_o)
  else $error("pd_trace_buffer: line write outside capture");

  ap_pending_from_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_valid_q |-> $past(write_enable))
  else $error("pd_trace_buffer: waiting write not taken during capture");

  ap_no_write_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && !capturing_o |-> (bank_write & ~pending_hit) == '0)
  else $error("pd_trace_buffer: write to a stopped or frozen buffer");

  ap_line_pos_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_enable && lines_i[LinesPerClock-1].valid
    |-> 7'(line_pos_i) + 7'(LinesPerClock) <= 7'(LinesPerBlock))
  else $error("pd_trace_buffer: closed lines of one clock cross a block");

  for (genvar line = 1; line < LinesPerClock; line++) begin : g_line_checks
    ap_lines_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lines_i[line].valid |-> lines_i[line-1].valid)
    else $error("pd_trace_buffer: line %0d without the one before", line);
  end

  ap_read_waits_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q == ReadIdle && rd_req_i |=> ##[0:1] rd_ack_o)
  else $error("pd_trace_buffer: line copy took more than one retry");

  ap_read_retry_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q == ReadIdle && rd_req_i && !read_issue |-> read_busy)
  else $error("pd_trace_buffer: line copy delayed without a bank conflict");

  ap_stage_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_grant |-> !bank_write[stage_bank] && !bank_read[stage_bank])
  else $error("pd_trace_buffer: staged-line read meets another access of bank %0d", stage_bank);

  ap_read_line_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q != ReadIdle |-> rd_req_i && rd_line_i[LineIndexWidth-1:0] == read_line_q)
  else $error("pd_trace_buffer: line copy request dropped or changed before its acknowledge");
`endif

endmodule
