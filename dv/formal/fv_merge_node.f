rtl/pd_pkg.sv
rtl/pd_merge_buffer.sv
rtl/pd_merge_node.sv
dv/formal/fv_merge_node.sv
dv/formal/tb_fv_merge_node.sv
