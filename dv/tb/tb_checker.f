-f rtl/pd_checker.f
dv/tb/pd_checker_model_pkg.sv
dv/tb/pd_host_sched.sv
dv/tb/tb_checker.sv
dv/tb/tb_checker_cfg.sv
dv/tb/pd_cover_checker.sv
dv/tb/pd_cover_drop_queue.sv
dv/model/pd_timing_model.c
