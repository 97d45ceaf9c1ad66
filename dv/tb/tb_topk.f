rtl/pd_pkg.sv
rtl/pd_stats_pkg.sv
rtl/pd_topk.sv
dv/tb/tb_topk.sv
dv/tb/tb_topk_min.sv
dv/tb/tb_topk_max.sv
dv/tb/pd_cover_topk.sv
dv/model/pd_topk_model.c
