rtl/pd_pkg.sv
rtl/pd_fifo.sv
rtl/pd_merge_pair.sv
dv/formal/fv_merge_pair.sv
dv/formal/tb_fv_merge_pair.sv
