rtl/pd_fifo.sv
dv/formal/fv_fifo.sv
dv/formal/tb_fv_fifo.sv
