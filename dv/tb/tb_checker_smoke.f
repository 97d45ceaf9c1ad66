-f rtl/pd_checker.f
dv/tb/tb_checker_smoke.sv
dv/tb/pd_cover_checker.sv
dv/tb/pd_cover_drop_queue.sv
