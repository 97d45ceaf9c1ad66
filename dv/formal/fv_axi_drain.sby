[tasks]
limits
beats
reach

[options]
limits: mode prove
limits: depth 4
beats: mode bmc
beats: depth 20
reach: mode cover
reach: depth 16

[engines]
limits: smtbmc yices
beats: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
limits: read_slang -D FORMAL -D FV_NO_BEATS pd_pkg.sv pd_fifo.sv pd_sat_counter.sv pd_axi_drain_regs.sv pd_axi_drain.sv fv_axi_drain.sv --top fv_axi_drain
reach: read_slang -D FORMAL -D FV_NO_BEATS -D FV_COVER pd_pkg.sv pd_fifo.sv pd_sat_counter.sv pd_axi_drain_regs.sv pd_axi_drain.sv fv_axi_drain.sv --top fv_axi_drain
beats: read_slang -D FORMAL pd_pkg.sv pd_fifo.sv pd_sat_counter.sv pd_axi_drain_regs.sv pd_axi_drain.sv fv_axi_drain.sv --top fv_axi_drain
prep -top fv_axi_drain

[files]
rtl/pd_pkg.sv
rtl/pd_fifo.sv
rtl/pd_sat_counter.sv
rtl/pd_axi_drain_regs.sv
rtl/pd_axi_drain.sv
dv/formal/fv_axi_drain.sv
