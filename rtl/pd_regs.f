rtl/pd_pkg.sv
rtl/pd_sat_counter.sv
rtl/pd_counters.sv
rtl/pd_regs.sv
