rtl/pd_pkg.sv
rtl/pd_chk_pkg.sv
rtl/pd_trig_pkg.sv
rtl/pd_stats_pkg.sv
syn/fakeram_models.sv
dv/tb/pd_top_netlist.sv
dv/tb/pd_tb_pkg.sv
dv/tb/pd_checker_model_pkg.sv
dv/tb/pd_host_sched.sv
dv/tb/tb_axi_mem.sv
+incdir+dv/tb
dv/tb/tb_top.sv
dv/tb/pd_tb_builds.sv
dv/model/pd_trace_model.c
dv/model/pd_codec_model.c
dv/model/pd_trigger_model.c
dv/model/pd_timing_model.c
dv/model/pd_hotrow_model.c
dv/model/pd_topk_model.c
