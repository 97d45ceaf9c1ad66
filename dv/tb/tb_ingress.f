rtl/pd_pkg.sv
rtl/pd_timebase.sv
-f rtl/pd_ingress.f
dv/tb/tb_ingress.sv
dv/tb/tb_ingress_min.sv
dv/tb/tb_ingress_max.sv
dv/tb/pd_cover_ingress_skid.sv
