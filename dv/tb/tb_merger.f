rtl/pd_pkg.sv
-f rtl/pd_trace_path.f
dv/tb/tb_merger.sv
dv/tb/tb_merger_max.sv
