-f rtl/pd_top.f
dv/tb/pd_tb_pkg.sv
dv/tb/pd_checker_model_pkg.sv
dv/tb/pd_host_sched.sv
dv/tb/tb_axi_mem.sv
+incdir+dv/tb
dv/tb/tb_top.sv
dv/tb/pd_tb_builds.sv
-f dv/tb/pd_cover.f
dv/model/pd_trace_model.c
dv/model/pd_codec_model.c
dv/model/pd_trigger_model.c
dv/model/pd_timing_model.c
dv/model/pd_hotrow_model.c
dv/model/pd_topk_model.c
