-f rtl/pd_top.f
dv/tb/tb_trigger.sv
