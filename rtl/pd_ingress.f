rtl/pd_ingress_skid.sv
rtl/pd_ingress.sv
