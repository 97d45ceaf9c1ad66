[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL pd_pkg.sv pd_fifo.sv pd_merge_pair.sv fv_merge_pair.sv --top fv_merge_pair
prep -top fv_merge_pair

[files]
rtl/pd_pkg.sv
rtl/pd_fifo.sv
rtl/pd_merge_pair.sv
dv/formal/fv_merge_pair.sv
