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
