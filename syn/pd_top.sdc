# 550 MHz DFI clock, in ps as the ASAP7 libraries are
set clock_period 1818
create_clock -name clk -period $clock_period [get_ports clk_i]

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
