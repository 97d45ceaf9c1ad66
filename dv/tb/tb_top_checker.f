-f rtl/pd_top.f
dv/tb/pd_tb_pkg.sv
dv/tb/pd_checker_model_pkg.sv
dv/tb/pd_host_sched.sv
dv/tb/tb_top_checker.sv
dv/tb/pd_cover_top.sv
dv/tb/pd_cover_ingress_skid.sv
dv/tb/pd_cover_checker.sv
dv/tb/pd_cover_drop_queue.sv
dv/tb/pd_cover_trace_fifo.sv
dv/tb/pd_cover_codec.sv
dv/tb/pd_cover_side_queue.sv
dv/tb/pd_cover_packer.sv
dv/tb/pd_cover_trace_ring.sv
dv/tb/pd_cover_trigger.sv
dv/tb/pd_cover_trig_seq.sv
dv/tb/pd_cover_topk.sv
dv/tb/pd_cover_hotrow.sv
dv/tb/pd_cover_axi_drain.sv
dv/model/pd_trace_model.c
dv/model/pd_codec_model.c
dv/model/pd_timing_model.c
