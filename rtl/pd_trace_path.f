rtl/pd_fifo.sv
rtl/pd_credit_count.sv
rtl/pd_sat_counter.sv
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
