rtl/pd_pkg.sv
rtl/pd_stats_pkg.sv
rtl/pd_hotrow.sv
dv/tb/tb_hotrow.sv
dv/tb/pd_cover_hotrow.sv
