module pd_top #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg,
  parameter type slot_t = pd_pkg::pd_slot_t,
  parameter type apb_req_t = pd_pkg::pd_apb_req_t,
  parameter type apb_rsp_t = pd_pkg::pd_apb_rsp_t,
  parameter type axi_req_t = pd_pkg::pd_axi_req_t,
  parameter type axi_rsp_t = pd_pkg::pd_axi_rsp_t
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  slot_t [Cfg.NumSubch-1:0][7:0] tap_i,
  input  logic  [63:0]                  systime_i,
  input  logic                          systime_load_i,
  input  logic                          trig_i,
  output logic                          trig_o,
  input  apb_req_t                      apb_req_i,
  output apb_rsp_t                      apb_rsp_o,
  output axi_req_t                      axi_req_o,
  input  axi_rsp_t                      axi_rsp_i,
  output logic                          irq_o
);

  import pd_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;

  // configuration
  pd_ctrl_t           ctrl;
  pd_timing_t         timing;
  logic        [63:0] rule_enable;
  logic        [63:0] margin_mask;
  logic        [23:0] pretrig_depth;
  logic               sw_trigger;

  // time base
  pd_itime_t stamp_itime;
  pd_ts_t    stamp_ts;
  pd_itime_t now;
  logic      load_seen;
  pd_itime_t load_itime;
  pd_rec_t   tl_rec;

  // ingress
  pd_lanes_t [NumSubch-1:0] ingress_lanes;
  pd_drop_t  [NumSubch-1:0] ingress_drop;
  pd_itime_t [NumSubch-1:0] ingress_released;

  // tracker and checker
  pd_lanes_t [NumSubch-1:0]                  trace_lanes;
  pd_drop_t  [NumSubch-1:0]                  trace_drop;
  pd_itime_t [NumSubch-1:0]                  trace_released;
  pd_viol_t  [NumSubch-1:0][NumLanes:0]      viol;
  pd_itime_t [NumSubch-1:0]                  viol_wm;
  logic      [NumRules-1:0][7:0]             viol_inc;
  logic      [15:0]                          skipped_inc;
  pd_margin_t [NumRules-1:0]                 min_margin;
  logic      [NumRules-1:0]                  min_clear;
  pd_margin_t                                margin_sample;

  // trace path
  pd_rec_t [merge_out(Cfg.NumSubch)-1:0] merged_recs;
  logic                      merged_valid;
  logic                      merged_ready;
  logic [NumSubch-1:0][7:0]  trace_drop_inc;
  logic [7:0]                side_drop_inc;
  logic                      gap_event;
  pd_rec_t                   seq_trig_rec;
  pd_itime_t                 seq_trig_bound;
  pd_rec_t                   stats_rec;
  pd_itime_t                 stats_bound;
  logic                      stats_ready;

  // packer and buffer
  pd_line_t [lines_per_clock(Cfg.NumSubch)-1:0] packer_lines;
  pd_line_t                     packer_open_line;
  logic [31:0]                  packer_records;
  logic [31:0]                  records_kept;
  logic [31:0]                  block_seq;
  logic [31:0]                  packer_block_seq;
  logic [BufferBanks-1:0]       packer_bank_write;
  logic [BufferBanks-1:0][lines_per_clock(Cfg.NumSubch):0] packer_bank_select;
  logic [BufferBanks-1:0][$clog2(Cfg.BufferKiB)-1:0] packer_bank_addr;
  logic [$clog2(Cfg.BufferKiB*1024/LineBytes)-1:0] packer_fill_line;
  logic                         packer_block_start;
  logic [31:0]                  packer_block_count;
  logic                         packer_block_end;
  logic                         packer_trigger;
  logic [31:0]                  packer_trigger_count;
  logic [5:0]                   packer_trigger_pos;
  logic                         trigger_settled;
  logic [31:0]                  limit_block;
  logic                         capturing;
  logic                         intake;
  pd_itime_t                    merged_bound;
  logic                         stop_passed;
  logic                         ending;
  logic                         rd_req;
  logic [19:0]                  rd_line;
  logic                         rd_ack;
  logic [511:0]                 rd_data;
  logic                         triggered;
  logic                         done;
  logic                         wrapped;
  logic                         frozen;
  logic [19:0]                  write_line;
  logic [19:0]                  oldest_line;
  logic [19:0]                  trig_line;
  logic [31:0]                  trig_count;
  logic                         trigger_event;
  logic                         done_event;

  // staging for the drain
  logic                         capture_start;
  logic                         open_dirty;
  logic                         clamped;
  logic                         fifo_mode;
  logic [17:0]                  ring_blocks;
  logic                         stage_valid;
  logic [19:0]                  stage_line;
  logic                         stage_ready;
  logic                         stage_data_valid;
  logic [511:0]                 stage_data;
  logic                         packer_hold;
  logic                         drain_hold;
  logic                         packer_flush;

  logic [NumSubch-1:0][3:0] skid_drop_inc;

  // unit register windows and interrupt events
  pd_ureg_req_t [NumUnitWindows-1:0] unit_req;
  pd_ureg_rsp_t [NumUnitWindows-1:0] unit_rsp;
  logic                              window_event;
  logic                              drain_error;
  logic                              ring_threshold;

  // time base
  pd_timebase #(
    .Cfg(Cfg)
  ) u_timebase (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .systime_i     (systime_i),
    .systime_load_i(systime_load_i),
    .stamp_itime_o (stamp_itime),
    .stamp_ts_o    (stamp_ts),
    .now_o         (now),
    .load_seen_o   (load_seen),
    .load_itime_o  (load_itime),
    .tl_rec_o      (tl_rec)
  );

  // ingress
  pd_ingress #(
    .Cfg   (Cfg),
    .slot_t(slot_t)
  ) u_ingress (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tap_i         (tap_i),
    .stamp_itime_i (stamp_itime),
    .stamp_ts_i    (stamp_ts),
    .lanes_o       (ingress_lanes),
    .drop_o        (ingress_drop),
    .released_o    (ingress_released)
  );

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_skid_count
    assign skid_drop_inc[subch] = ingress_drop[subch].valid ? ingress_drop[subch].count : '0;
  end

  // trigger sequencer
  pd_trigger #(
    .Cfg(Cfg)
  ) u_trigger (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lanes_i      (ingress_lanes),
    .released_i   (ingress_released),
    .viol_i       (viol),
    .stamp_itime_i(stamp_itime),
    .stamp_ts_i   (stamp_ts),
    .trig_i       (trig_i),
    .trig_o       (trig_o),
    .rec_o        (seq_trig_rec),
    .bound_o      (seq_trig_bound),
    .req_i        (unit_req[UnitTrigger]),
    .rsp_o        (unit_rsp[UnitTrigger])
  );

  // tracker and checker
  if (Cfg.HasChecker) begin : g_checker
    pd_checker #(
      .Cfg(Cfg)
    ) u_checker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (ctrl.check),
      .timing_i       (timing),
      .rule_enable_i  (rule_enable),
      .margin_mask_i  (margin_mask),
      .lanes_i        (ingress_lanes),
      .drop_i         (ingress_drop),
      .released_i     (ingress_released),
      .load_seen_i    (load_seen),
      .load_itime_i   (load_itime),
      .stamp_ts_i     (stamp_ts),
      .lanes_o        (trace_lanes),
      .drop_o         (trace_drop),
      .released_o     (trace_released),
      .viol_o         (viol),
      .viol_wm_o      (viol_wm),
      .viol_inc_o     (viol_inc),
      .skipped_inc_o  (skipped_inc),
      .min_margin_o   (min_margin),
      .min_clear_i    (min_clear),
      .margin_sample_o(margin_sample)
    );
  end else begin : g_no_checker
    assign trace_lanes    = ingress_lanes;
    assign trace_drop     = ingress_drop;
    assign trace_released = ingress_released;
    assign viol           = '0;
    assign viol_wm        = '1;
    assign viol_inc       = '0;
    assign skipped_inc    = '0;
    assign min_margin     = '0;
    assign margin_sample  = '0;

    // checker settings without a checker
    logic unused_checker;
    assign unused_checker = ^{timing, rule_enable, margin_mask, load_seen, load_itime, min_clear};
  end

  // trace path

  pd_trace_path #(
    .Cfg(Cfg)
  ) u_trace_path (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .capture_i       (capturing),
    .intake_i        (intake),
    .ending_i        (ending),
    .codec_i         (ctrl.codec),
    .block_start_i   (packer_block_start),
    .flush_i         (packer_flush),
    .ureg_req_i      (unit_req[UnitTracePath]),
    .ureg_rsp_o      (unit_rsp[UnitTracePath]),
    .lanes_i         (trace_lanes),
    .drop_i          (trace_drop),
    .released_i      (trace_released),
    .viol_i          (viol),
    .viol_wm_i       (viol_wm),
    .tl_rec_i        (tl_rec),
    .now_i           (now),
    .stamp_ts_i      (stamp_ts),
    .sw_trigger_i    (sw_trigger),
    .seq_trig_rec_i  (seq_trig_rec),
    .seq_trig_bound_i(seq_trig_bound),
    .stats_rec_i     (stats_rec),
    .stats_bound_i   (stats_bound),
    .stats_ready_o   (stats_ready),
    .out_recs_o      (merged_recs),
    .out_valid_o     (merged_valid),
    .out_ready_i     (merged_ready),
    .out_bound_o     (merged_bound),
    .trace_drop_inc_o(trace_drop_inc),
    .side_drop_inc_o (side_drop_inc),
    .gap_event_o     (gap_event)
  );

  // statistics
  if (Cfg.HasStats) begin : g_stats
    pd_stats #(
      .Cfg(Cfg)
    ) u_stats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (ctrl.stats),
      .lanes_i       (ingress_lanes),
      .margin_i      (margin_sample),
      .stamp_itime_i (stamp_itime),
      .stamp_ts_i    (stamp_ts),
      .ureg_req_i    (unit_req[UnitStats]),
      .ureg_rsp_o    (unit_rsp[UnitStats]),
      .rec_o         (stats_rec),
      .bound_o       (stats_bound),
      .ready_i       (stats_ready),
      .window_event_o(window_event)
    );
  end else begin : g_no_stats
    assign stats_rec           = '0;
    assign stats_bound         = '1;
    assign unit_rsp[UnitStats] = '{hit: 1'b1, rdata: '0};
    assign window_event        = 1'b0;

    logic unused_stats;
    assign unused_stats = ^{margin_sample, unit_req[UnitStats], stats_ready};
  end

  // packer
  pd_packer #(
    .Cfg(Cfg)
  ) u_packer (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_recs_i  (merged_recs),
    .in_valid_i (merged_valid),
    .in_ready_o (merged_ready),
    .capturing_i      (capturing),
    .intake_i         (intake),
    .now_i            (now),
    .in_bound_i       (merged_bound),
    .codec_i          (ctrl.codec),
    .trigger_settled_i(trigger_settled),
    .limit_block_i    (limit_block),
    .hold_i           (packer_hold),
    .flush_i          (packer_flush),
    .lines_o          (packer_lines),
    .open_line_o      (packer_open_line),
    .bank_write_o     (packer_bank_write),
    .bank_select_o    (packer_bank_select),
    .bank_addr_o      (packer_bank_addr),
    .fill_line_o      (packer_fill_line),
    .records_o        (packer_records),
    .block_seq_o      (packer_block_seq),
    /* verilator lint_off PINCONNECTEMPTY */
    .line_pos_o       (),
    /* verilator lint_on PINCONNECTEMPTY */
    .block_start_o    (packer_block_start),
    .block_count_o    (packer_block_count),
    .block_end_o      (packer_block_end),
    .trigger_o        (packer_trigger),
    .trigger_count_o  (packer_trigger_count),
    .trigger_pos_o    (packer_trigger_pos),
    .stop_passed_o    (stop_passed)
  );

  // trace buffer
  pd_trace_buffer #(
    .Cfg(Cfg)
  ) u_buffer (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctrl_i         (ctrl),
    .pretrig_depth_i(pretrig_depth),
    .fifo_mode_i    (fifo_mode),
    .ring_blocks_i  (ring_blocks),
    .lines_i        (packer_lines),
    .open_line_i    (packer_open_line),
    .bank_write_i   (packer_bank_write),
    .bank_select_i  (packer_bank_select),
    .bank_addr_i    (packer_bank_addr),
    .fill_line_i    (packer_fill_line),
    .block_seq_i    (packer_block_seq),
    .block_start_i  (packer_block_start),
    .block_count_i  (packer_block_count),
    .block_end_i    (packer_block_end),
    .trigger_i      (packer_trigger),
    .trigger_count_i(packer_trigger_count),
    .trigger_pos_i  (packer_trigger_pos),
    .records_i      (packer_records),
    .drain_hold_i   (drain_hold),
    .hold_i         (packer_hold),
    .stop_passed_i  (stop_passed),
    .start_o        (capture_start),
    .capturing_o    (capturing),
    .intake_o       (intake),
    .ending_o       (ending),
    .trigger_settled_o(trigger_settled),
    .limit_block_o  (limit_block),
    .rd_req_i       (rd_req),
    .rd_line_i      (rd_line),
    .rd_ack_o       (rd_ack),
    .rd_data_o      (rd_data),
    .triggered_o    (triggered),
    .done_o         (done),
    .wrapped_o      (wrapped),
    .frozen_o       (frozen),
    .open_dirty_o   (open_dirty),
    .clamped_o      (clamped),
    .write_line_o   (write_line),
    .oldest_line_o  (oldest_line),
    .trig_line_o    (trig_line),
    .trig_count_o   (trig_count),
    .records_kept_o (records_kept),
    .block_seq_o    (block_seq),
    .trigger_event_o(trigger_event),
    .done_event_o   (done_event),
    .stage_valid_i  (stage_valid),
    .stage_line_i   (stage_line),
    .stage_ready_o  (stage_ready),
    .stage_data_valid_o(stage_data_valid),
    .stage_data_o   (stage_data)
  );

  // AXI drain
  if (Cfg.HasAxiDrain) begin : g_drain
    pd_axi_drain #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
    ) u_drain (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ureg_req_i       (unit_req[UnitDrain]),
      .ureg_rsp_o       (unit_rsp[UnitDrain]),
      .axi_mode_i       (ctrl.axi_mode),
      .start_i          (capture_start),
      .capturing_i      (capturing),
      .write_line_i     (write_line),
      .open_dirty_i     (open_dirty),
      .clamped_i        (clamped),
      .fifo_mode_o      (fifo_mode),
      .ring_blocks_o    (ring_blocks),
      .stage_valid_o    (stage_valid),
      .stage_line_o     (stage_line),
      .stage_ready_i    (stage_ready),
      .stage_data_valid_i(stage_data_valid),
      .stage_data_i     (stage_data),
      .hold_o           (packer_hold),
      .drain_hold_o     (drain_hold),
      .flush_o          (packer_flush),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i),
      .error_event_o    (drain_error),
      .threshold_event_o(ring_threshold)
    );
  end else begin : g_no_drain
    assign axi_req_o           = '0;
    assign unit_rsp[UnitDrain] = '{hit: 1'b1, rdata: '0};
    assign drain_error         = 1'b0;
    assign ring_threshold      = 1'b0;
    assign fifo_mode           = 1'b0;
    assign ring_blocks         = '0;
    assign stage_valid         = 1'b0;
    assign stage_line          = '0;
    assign packer_hold         = 1'b0;
    assign drain_hold          = 1'b0;
    assign packer_flush        = 1'b0;

    logic unused_drain;
    assign unused_drain = ^{axi_rsp_i, unit_req[UnitDrain], capture_start, open_dirty, clamped,
                            stage_ready, stage_data_valid, stage_data};
  end

  // registers
  pd_regs #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .apb_req_i       (apb_req_i),
    .apb_rsp_o       (apb_rsp_o),
    .ctrl_o          (ctrl),
    .timing_o        (timing),
    .rule_enable_o   (rule_enable),
    .margin_mask_o   (margin_mask),
    .pretrig_depth_o (pretrig_depth),
    .sw_trigger_o    (sw_trigger),
    .rd_req_o        (rd_req),
    .rd_line_o       (rd_line),
    .rd_ack_i        (rd_ack),
    .rd_data_i       (rd_data),
    .capturing_i     (capturing),
    .triggered_i     (triggered),
    .done_i          (done),
    .wrapped_i       (wrapped),
    .frozen_i        (frozen),
    .write_line_i    (write_line),
    .oldest_line_i   (oldest_line),
    .trig_line_i     (trig_line),
    .trig_count_i    (trig_count),
    .records_i       (records_kept),
    .block_seq_i     (block_seq),
    .trigger_event_i (trigger_event),
    .done_event_i    (done_event),
    .stamp_itime_i   (stamp_itime),
    .stamp_ts_i      (stamp_ts),
    .skid_drop_inc_i (skid_drop_inc),
    .trace_drop_inc_i(trace_drop_inc),
    .side_drop_inc_i (side_drop_inc),
    .gap_event_i     (gap_event),
    .viol_inc_i      (viol_inc),
    .skipped_inc_i   (skipped_inc),
    .min_margin_i    (min_margin),
    .min_clear_o     (min_clear),
    .unit_req_o      (unit_req),
    .unit_rsp_i      (unit_rsp),
    .window_event_i  (window_event),
    .drain_error_i   (drain_error),
    .ring_threshold_i(ring_threshold),
    .irq_o           (irq_o)
  );

  // the trace path decodes its window itself
  logic unused;
  assign unused = ^{unit_req[UnitTracePath]};

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.NumSubch >= 1 && Cfg.NumSubch <= MaxSubch);
    assert (Cfg.NumRanks >= 1 && Cfg.NumRanks <= MaxRanks);
    assert (Cfg.NumBankGroups >= 2 && Cfg.NumBankGroups <= MaxBankGroups);
    assert (Cfg.NumBanksPerGroup == 2 || Cfg.NumBanksPerGroup == 4);
    assert (Cfg.TsWidth >= 48 && Cfg.TsWidth <= TsMaxWidth);
    assert (Cfg.BufferKiB >= 64 && Cfg.BufferKiB <= 1024 && (Cfg.BufferKiB & (Cfg.BufferKiB - 1)) == 0);
    assert (Cfg.AxiDataWidth inside {128, 256, 512});
  end

  ap_packer_lines_in_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    packer_lines[1].valid |-> packer_lines[0].valid);

  // The trace path takes every arrival while intake is high and registers
  // the stop clock from the clock number a clock late. Intake can fall in the
  // next clock, so the ingress and checker latency must keep every arrival at
  // or before that clock, or a command or skid loss stamped after the clear
  // would pass the stop gate.
  logic [15:0] now_clock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_clock_q <= '0;
    end else begin
      now_clock_q <= now[18:3];
    end
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_stop_checks
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      ap_lane_before_open_stop :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        intake && trace_lanes[subch][lane].valid |->
          $signed(now_clock_q - trace_lanes[subch][lane].itime[18:3]) >= 0)
      else $error("pd_top: lane of clock %0d reaches the stop gate with intake in clock %0d",
                  $sampled(trace_lanes[subch][lane].itime[18:3]), $sampled(now_clock_q));
    end

    ap_drop_before_open_stop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      intake && trace_drop[subch].valid |->
        $signed(now_clock_q - trace_drop[subch].first_itime[18:3]) >= 0)
    else $error("pd_top: skid loss of clock %0d reaches the stop gate with intake in clock %0d",
                $sampled(trace_drop[subch].first_itime[18:3]), $sampled(now_clock_q));
  end
`endif

endmodule
