# 550 MHz DFI clock, in ps as the ASAP7 libraries are
set clock_period 1818
create_clock -name clk -period $clock_period [get_ports clk_i]

# clock margins
# setup: 40 ps of PLL period jitter and 20 ps for crosstalk, which the extraction does not time
set_clock_uncertainty -setup 60 [get_clocks clk]
# hold: skew and on-chip variation that no derate covers in these runs
set_clock_uncertainty -hold 25 [get_clocks clk]
# sink slew of an ASAP7 clock tree, for the runs before the tree is built
set_clock_transition 40 [get_clocks clk]

# ports
# The scheduler, the APB and AXI fabric and the system timer are taken to
# launch and capture on clk with about a third of the period spent outside.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
