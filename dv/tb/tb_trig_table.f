rtl/pd_pkg.sv
rtl/pd_trig_pkg.sv
rtl/pd_trig_table.sv
dv/tb/tb_trig_table.sv
