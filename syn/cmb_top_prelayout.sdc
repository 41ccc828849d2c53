# Read by synthesis after cmb_top.sdc, never by layout.

# Before placement the reset is one unbuffered net to every flop, so its paths say nothing about
# the logic. Layout buffers it and times it with the rest.
set_false_path -from [get_ports rst_n]

# Before the clock tree our flops take the clock at the root, so the ports' virtual clock does too.
set_clock_latency -source 0 [get_clocks port_clk]
