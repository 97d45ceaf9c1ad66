rtl/pd_pkg.sv
rtl/pd_sat_counter.sv
rtl/pd_raw_format.sv
rtl/pd_qualifier.sv
dv/tb/tb_qualifier.sv
