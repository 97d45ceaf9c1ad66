-f rtl/pd_top.f
dv/tb/tb_trigger.sv
-f dv/tb/pd_cover.f
