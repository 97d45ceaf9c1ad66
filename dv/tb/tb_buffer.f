rtl/pd_pkg.sv
rtl/pd_sram_1p.sv
rtl/pd_packer.sv
rtl/pd_trace_ring.sv
rtl/pd_trace_buffer.sv
dv/tb/tb_buffer.sv
dv/tb/tb_buffer_256.sv
dv/tb/tb_buffer_1024.sv
dv/tb/pd_cover_packer.sv
dv/tb/pd_cover_trace_ring.sv
