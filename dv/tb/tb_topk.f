rtl/pd_pkg.sv
rtl/pd_stats_pkg.sv
rtl/pd_topk.sv
dv/tb/tb_topk.sv
