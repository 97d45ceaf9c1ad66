rtl/pd_pkg.sv
rtl/pd_ingress_skid.sv
rtl/pd_ingress.sv
dv/formal/fv_ingress.sv
dv/formal/tb_fv_ingress.sv
