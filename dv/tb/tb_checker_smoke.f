-f rtl/pd_checker.f
dv/tb/tb_checker_smoke.sv
