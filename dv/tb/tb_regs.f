-f rtl/pd_regs.f
dv/tb/tb_apb_checker.sv
dv/tb/tb_regs.sv
dv/tb/tb_regs_header.c
