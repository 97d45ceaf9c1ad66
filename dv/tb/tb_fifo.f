rtl/pd_fifo.sv
dv/tb/tb_fifo.sv
