[tasks]
check
reach

[options]
check: mode bmc
reach: mode cover
depth 5

[engines]
smtbmc yices

[script]
check: read_slang -D FORMAL -G NumSubch=1 pd_pkg.sv pd_ingress_skid.sv pd_ingress.sv fv_ingress.sv --top fv_ingress
reach: read_slang -D FORMAL -D FV_COVER -G NumSubch=1 pd_pkg.sv pd_ingress_skid.sv pd_ingress.sv fv_ingress.sv --top fv_ingress
prep -top fv_ingress

[files]
rtl/pd_pkg.sv
rtl/pd_ingress_skid.sv
rtl/pd_ingress.sv
dv/formal/fv_ingress.sv
