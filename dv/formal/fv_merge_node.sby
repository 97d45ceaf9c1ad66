[tasks]
registered check
direct check
registered_reach registered reach
direct_reach direct reach

[options]
check: mode bmc
check: depth 9
reach: mode cover
reach: depth 12

[engines]
check: smtbmc bitwuzla
reach: smtbmc yices

[script]
registered: read_slang -D FORMAL -D SYNTHESIS pd_pkg.sv pd_merge_buffer.sv pd_merge_node.sv fv_merge_node.sv --top fv_merge_node -G WidthIn=1
direct: read_slang -D FORMAL -D SYNTHESIS pd_pkg.sv pd_merge_buffer.sv pd_merge_node.sv fv_merge_node.sv --top fv_merge_node -G WidthIn=1 -G Direct=1
prep -top fv_merge_node

[files]
rtl/pd_pkg.sv
rtl/pd_merge_buffer.sv
rtl/pd_merge_node.sv
dv/formal/fv_merge_node.sv
