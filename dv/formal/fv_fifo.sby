[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -D FORMAL -G Depth=3 pd_fifo.sv fv_fifo.sv --top fv_fifo
depth4: read_slang -D FORMAL -G Depth=4 pd_fifo.sv fv_fifo.sv --top fv_fifo
prep -top fv_fifo

[files]
rtl/pd_fifo.sv
dv/formal/fv_fifo.sv
