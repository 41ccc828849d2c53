# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries.

set clock_period 2604

# CLOCK
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# The logic beyond the AXI and APB ports is given a fifth of the cycle. The SoC's flops beyond
# them are taken to sit behind a clock tree like ours, so every port delay counts from the clock's
# arrival at one of our own flops, the APB ready register, and follows the tree at each corner. A
# virtual clock with one source latency could match only one corner, because the tree of the 2-PE
# layout reached our flops 589 to 671 ps after the root at WC but 369 to 402 ps at BC. Before the
# tree the clock is ideal, so synthesis times the ports from the root. A reference pin that no
# longer exists stops read_sdc, and the pattern must then follow the register's new name.
set port_reference   [get_pins {u_cmdproc/u_regs.ready_q*/CLK}]
set input_delay_max  [expr {0.2 * $clock_period}]
set input_delay_min  60
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min -20

set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock clk -reference_pin $port_reference -max $input_delay_max $data_inputs
set_input_delay  -clock clk -reference_pin $port_reference -min $input_delay_min $data_inputs
set_output_delay -clock clk -reference_pin $port_reference -max $output_delay_max [all_outputs]
set_output_delay -clock clk -reference_pin $port_reference -min $output_delay_min [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
