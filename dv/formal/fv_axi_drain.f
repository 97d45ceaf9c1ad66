rtl/pd_pkg.sv
rtl/pd_fifo.sv
rtl/pd_sat_counter.sv
rtl/pd_axi_drain_regs.sv
rtl/pd_axi_drain.sv
dv/formal/fv_axi_drain.sv
dv/formal/tb_fv_axi_drain.sv
