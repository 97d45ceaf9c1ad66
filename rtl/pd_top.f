rtl/pd_pkg.sv
rtl/pd_chk_pkg.sv
rtl/pd_trig_pkg.sv
rtl/pd_fifo.sv
rtl/pd_credit_count.sv
rtl/pd_sram_1p.sv
rtl/pd_sat_counter.sv
rtl/pd_timebase.sv
rtl/pd_ingress_skid.sv
rtl/pd_ingress.sv
rtl/pd_drop_queue.sv
rtl/pd_lane_prep.sv
rtl/pd_bank_table.sv
rtl/pd_rank_table.sv
rtl/pd_cross_table.sv
rtl/pd_refresh_track.sv
rtl/pd_raa_track.sv
rtl/pd_bank_tracker.sv
rtl/pd_rule_eval.sv
rtl/pd_margin_lanes.sv
rtl/pd_timing_checker.sv
rtl/pd_margin_min.sv
rtl/pd_checker.sv
rtl/pd_gap_tracker.sv
rtl/pd_raw_format.sv
rtl/pd_qualifier.sv
rtl/pd_trace_fifo.sv
rtl/pd_codec_format.sv
rtl/pd_codec.sv
rtl/pd_record_queue.sv
rtl/pd_merge_pair.sv
rtl/pd_side_queue.sv
rtl/pd_merge_buffer.sv
rtl/pd_merge_leaf.sv
rtl/pd_merge_node.sv
rtl/pd_merger.sv
rtl/pd_trace_path.sv
rtl/pd_packer.sv
rtl/pd_trace_ring.sv
rtl/pd_trace_buffer.sv
rtl/pd_axi_drain_regs.sv
rtl/pd_axi_drain.sv
rtl/pd_stats_pkg.sv
rtl/pd_topk.sv
rtl/pd_hotrow.sv
rtl/pd_stats.sv
rtl/pd_counters.sv
rtl/pd_regs.sv
rtl/pd_trig_regs.sv
rtl/pd_trig_compare.sv
rtl/pd_trig_table.sv
rtl/pd_trig_loop.sv
rtl/pd_trig_path.sv
rtl/pd_trig_seq.sv
rtl/pd_trigger.sv
rtl/pd_top.sv
