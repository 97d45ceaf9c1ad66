module pd_trace_buffer #(
  parameter  pd_pkg::pd_cfg_t Cfg            = pd_pkg::PdDefaultCfg,
  localparam int unsigned     LinesPerClock  = pd_pkg::lines_per_clock(Cfg.NumSubch),
  localparam int unsigned     NumWrites      = LinesPerClock + 1,
  localparam int unsigned     NumLines       = Cfg.BufferKiB * 1024 / pd_pkg::LineBytes,
  localparam int unsigned     LineIndexWidth = $clog2(NumLines),
  localparam int unsigned     BankAddrWidth  = $clog2(NumLines / pd_pkg::BufferBanks)
) (
  input  logic                                                  clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  pd_pkg::pd_ctrl_t                                      ctrl_i,
  input  logic             [                              23:0] pretrig_depth_i,
  input  logic                                                  fifo_mode_i,
  input  logic             [                              17:0] ring_blocks_i,
  input  pd_pkg::pd_line_t [                LinesPerClock-1:0] lines_i,
  input  pd_pkg::pd_line_t                                      open_line_i,
  input  logic             [        pd_pkg::BufferBanks-1:0] bank_write_i,
  input  logic [pd_pkg::BufferBanks-1:0][NumWrites-1:0]        bank_select_i,
  input  logic [pd_pkg::BufferBanks-1:0][BankAddrWidth-1:0]    bank_addr_i,
  input  logic             [               LineIndexWidth-1:0] fill_line_i,
  input  logic             [                              31:0] block_seq_i,
  input  logic                                                  block_start_i,
  input  logic             [                              31:0] block_count_i,
  input  logic                                                  block_end_i,
  input  logic                                                  trigger_i,
  input  logic             [                              31:0] trigger_count_i,
  input  logic             [                               5:0] trigger_pos_i,
  input  logic             [                              31:0] records_i,
  input  logic                                                  drain_hold_i,
  input  logic                                                  hold_i,
  input  logic                                                  stop_passed_i,
  output logic                                                  start_o,
  output logic                                                  capturing_o,
  output logic                                                  intake_o,
  output logic                                                  ending_o,
  output logic                                                  trigger_settled_o,
  output logic             [                              31:0] limit_block_o,
  input  logic                                                  rd_req_i,
  input  logic             [                              19:0] rd_line_i,
  output logic                                                  rd_ack_o,
  output logic             [                             511:0] rd_data_o,
  output logic                                                  triggered_o,
  output logic                                                  done_o,
  output logic                                                  wrapped_o,
  output logic                                                  frozen_o,
  output logic                                                  open_dirty_o,
  output logic                                                  clamped_o,
  output logic             [                              19:0] write_line_o,
  output logic             [                              19:0] oldest_line_o,
  output logic             [                              19:0] trig_line_o,
  output logic             [                              31:0] trig_count_o,
  output logic             [                              31:0] records_kept_o,
  output logic             [                              31:0] block_seq_o,
  output logic                                                  trigger_event_o,
  output logic                                                  done_event_o,
  input  logic                                                  stage_valid_i,
  input  logic             [                              19:0] stage_line_i,
  output logic                                                  stage_ready_o,
  output logic                                                  stage_data_valid_o,
  output logic             [                             511:0] stage_data_o
);

  import pd_pkg::*;

  localparam int unsigned BankWidth = $clog2(BufferBanks);
  localparam int unsigned BankDepth = NumLines / BufferBanks;

  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;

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
    .fill_line_i      (20'(fill_line_i)),
    .block_seq_i      (block_seq_i),
    .block_start_i    (block_start_i),
    .block_count_i    (block_count_i),
    .block_end_i      (block_end_i),
    .trigger_i        (trigger_i),
    .trigger_count_i  (trigger_count_i),
    .trigger_pos_i    (trigger_pos_i),
    .records_i        (records_i),
    .drain_hold_i     (drain_hold_i),
    .hold_i           (hold_i),
    .stop_passed_i    (stop_passed_i),
    .start_o          (start_o),
    .capturing_o      (capturing_o),
    .intake_o         (intake_o),
    .ending_o         (ending_o),
    .write_enable_o   (write_enable),
    .trigger_settled_o(trigger_settled_o),
    .limit_block_o    (limit_block_o),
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
    .records_kept_o   (records_kept_o),
    .block_seq_o      (block_seq_o),
    .trigger_event_o  (trigger_event_o),
    .done_event_o     (done_event_o)
  );

  // The packer gives each bank its write enable, line address and the line
  // to take, so the writes are only steered here.
  logic [NumWrites-1:0][LineBits-1:0] write_data;

  always_comb begin
    for (int unsigned line = 0; line < LinesPerClock; line++) begin
      write_data[line] = lines_i[line].data;
    end
    write_data[LinesPerClock] = open_line_i.data;
  end

  // A write that loses its bank to a read retry waits here for one clock.
  // Its bank is free in the next clock, because the packer writes a bank in
  // consecutive clocks only for the same line, and that write replaces it.
  logic pending_valid_q;
  bank_t pending_bank_q;
  bank_addr_t pending_addr_q;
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
  bank_addr_t [BufferBanks-1:0] bank_addr;
  logic [BufferBanks-1:0][LineBits-1:0] bank_data;
  logic [BufferBanks-1:0][LineBits-1:0] bank_rdata;
  logic read_busy;
  logic read_issue;
  logic defer;

  always_comb begin
    for (int unsigned bank = 0; bank < BufferBanks; bank++) begin
      packer_hit[bank] = write_enable && bank_write_i[bank];
      bank_addr[bank]  = packer_hit[bank] ? bank_addr_i[bank] : pending_addr_q;
      bank_data[bank]  = packer_hit[bank] ? '0 : pending_data_q;
      for (int unsigned write = 0; write < NumWrites; write++) begin
        bank_data[bank] |= bank_select_i[bank][write] && packer_hit[bank] ? write_data[write] : '0;
      end
      pending_hit[bank] = pending_valid_q && pending_bank_q == bank_t'(bank) && !packer_hit[bank];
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

  // Drain reads of staged lines, in banks that nothing else uses in the
  // clock. A request that finds its bank busy waits in its own register, and
  // the ready that the drain sees is low while it waits.
  logic stage_ready_q;
  logic stage_wait_q;
  line_index_t stage_wait_line_q;
  logic stage_offer;
  line_index_t stage_line;
  bank_t stage_bank;
  logic stage_grant;
  logic stage_wait;
  logic [BufferBanks-1:0] bank_stage;
  logic stage_read_q;
  bank_t stage_bank_q;
  logic stage_data_valid_q;
  logic [LineBits-1:0] stage_data_q;

  assign stage_offer = stage_wait_q || (stage_valid_i && stage_ready_q);
  assign stage_line  = stage_wait_q ? stage_wait_line_q : stage_line_i[LineIndexWidth-1:0];
  assign stage_bank  = stage_line[BankWidth-1:0];
  assign stage_grant = stage_offer && !packer_hit[stage_bank] && !pending_hit[stage_bank] &&
      !bank_read[stage_bank];
  assign stage_wait  = stage_offer && !stage_grant;

  always_comb begin
    for (int unsigned bank = 0; bank < BufferBanks; bank++) begin
      bank_stage[bank] = stage_grant && stage_bank == bank_t'(bank);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_ready_q      <= 1'b0;
      stage_wait_q       <= 1'b0;
      stage_wait_line_q  <= '0;
      stage_read_q       <= 1'b0;
      stage_bank_q       <= '0;
      stage_data_valid_q <= 1'b0;
    end else begin
      stage_ready_q      <= !stage_wait;
      stage_wait_q       <= stage_wait;
      stage_read_q       <= stage_grant;
      stage_data_valid_q <= stage_read_q;
      if (stage_wait) begin
        stage_wait_line_q <= stage_line;
      end
      if (stage_grant) begin
        stage_bank_q <= stage_bank;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_read_q) begin
      stage_data_q <= bank_rdata[stage_bank_q];
    end
  end

  assign stage_ready_o      = stage_ready_q;
  assign stage_data_valid_o = stage_data_valid_q;
  assign stage_data_o       = stage_data_q;

  // line copies for the register block
  logic ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= ReadIdle;
      read_line_q <= '0;
      ack_bank_q  <= '0;
      ack_q       <= 1'b0;
    end else begin
      ack_q <= 1'b0;
      case (read_q)
        ReadIdle: begin
          if (rd_req_i) begin
            read_q      <= read_issue ? ReadAck : ReadRetry;
            read_line_q <= read_line;
            ack_bank_q  <= read_bank;
            ack_q       <= read_issue;
          end
        end
        ReadRetry: begin
          read_q <= ReadAck;
          ack_q  <= 1'b1;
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
      pending_bank_q <= read_bank;
      pending_addr_q <= bank_addr[read_bank];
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

  assign rd_ack_o  = ack_q;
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
        address = bank_addr[bank];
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

  // every line of the packer's clock goes to exactly one bank, and a bank takes one line
  logic [NumWrites-1:0] write_valid;
  logic [NumWrites-1:0][BankWidth:0] write_banks;

  always_comb begin
    for (int unsigned line = 0; line < LinesPerClock; line++) begin
      write_valid[line] = lines_i[line].valid;
    end
    write_valid[LinesPerClock] = open_line_i.valid;
    for (int unsigned write = 0; write < NumWrites; write++) begin
      write_banks[write] = '0;
      for (int unsigned bank = 0; bank < BufferBanks; bank++) begin
        write_banks[write] += (BankWidth + 1)'(bank_select_i[bank][write]);
      end
    end
  end

  for (genvar bank = 0; bank < BufferBanks; bank++) begin : g_bank_check
    ap_bank_one_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(bank_select_i[bank]) && bank_write_i[bank] == |bank_select_i[bank])
    else $error("pd_trace_buffer: bank %0d selects lines %b", bank, bank_select_i[bank]);
  end

  for (genvar write = 0; write < NumWrites; write++) begin : g_write_check
    ap_line_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_banks[write] == (BankWidth + 1)'(write_valid[write]))
    else $error("pd_trace_buffer: line %0d of the clock goes to %0d banks", write, write_banks[write]);
  end

  ap_pending_same_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_valid_q && packer_hit[pending_bank_q] |-> bank_addr_i[pending_bank_q] == pending_addr_q)
  else $error("pd_trace_buffer: waiting write meets another line of its bank");

  ap_pending_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_valid_q |=> !pending_valid_q)
  else $error("pd_trace_buffer: waiting write held a second clock");

  ap_defer_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) defer |-> !pending_valid_q)
  else $error("pd_trace_buffer: second write waits while one is waiting");

  ap_write_while_capturing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(bank_write & ~pending_hit) |-> write_enable && capturing_o)
  else $error("pd_trace_buffer: line write outside capture");

  ap_pending_from_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_valid_q |-> $past(write_enable))
  else $error("pd_trace_buffer: waiting write not taken during capture");

  ap_no_write_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && !capturing_o |-> (bank_write & ~pending_hit) == '0)
  else $error("pd_trace_buffer: write to a stopped or frozen buffer");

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

  ap_stage_wait_not_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_wait_q |-> !stage_ready_q)
  else $error("pd_trace_buffer: staged-line request taken while another waits");

  ap_stage_data_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_grant |=> ##1 stage_data_valid_o)
  else $error("pd_trace_buffer: staged line granted without its data two clocks later");

  ap_read_line_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q != ReadIdle |-> rd_req_i && rd_line_i[LineIndexWidth-1:0] == read_line_q)
  else $error("pd_trace_buffer: line copy request dropped or changed before its acknowledge");
`endif

endmodule
