# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries.

set clock_period 2604

# CLOCK
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# The logic beyond the AXI and APB ports is given a fifth of the cycle. Synthesis times setup
# only, so the minimum delays serve the hold checks of layout.
set input_delay_max  [expr {0.2 * $clock_period}]
set input_delay_min  60
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min -20

set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock clk -max $input_delay_max $data_inputs
set_input_delay  -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
