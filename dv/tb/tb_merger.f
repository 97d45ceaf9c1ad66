rtl/pd_pkg.sv
-f rtl/pd_trace_path.f
dv/tb/tb_merger.sv
dv/tb/tb_merger_max.sv
dv/tb/pd_cover_trace_fifo.sv
dv/tb/pd_cover_codec.sv
dv/tb/pd_cover_side_queue.sv
