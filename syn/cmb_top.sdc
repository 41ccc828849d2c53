# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries.

set clock_period 2604

# CLOCK
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# The logic beyond the AXI and APB ports is given a fifth of the cycle. The ports are timed
# against a virtual clock whose source latency stands for the clock tree that the SoC's flops
# beyond them sit behind. The 2-PE layout's tree reached our flops 550 to 915 ps after the root
# at WC, and about 460 to 510 ps at BC in its reported paths. 600 ps lies between, so neither the inputs' hold at WC
# nor the outputs' hold at BC needs long delay chains. Synthesis times setup only, with this
# latency set to zero again, so the minimum delays serve the hold checks of layout.
set port_clock_latency 600
set input_delay_max  [expr {0.2 * $clock_period}]
set input_delay_min  60
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min -20

create_clock -name port_clk -period $clock_period
set_clock_latency -source $port_clock_latency [get_clocks port_clk]
set_clock_uncertainty -setup 50 [get_clocks port_clk]
set_clock_uncertainty -hold 20 [get_clocks port_clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock port_clk -max $input_delay_max $data_inputs
set_input_delay  -clock port_clk -min $input_delay_min $data_inputs
set_output_delay -clock port_clk -max $output_delay_max [all_outputs]
set_output_delay -clock port_clk -min $output_delay_min [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
