# Read by synthesis after cmb_top.sdc, never by layout.

# Before placement the reset is one unbuffered net to every flop, so its paths say nothing about
# the logic. Layout buffers it and times it with the rest.
set_false_path -from [get_ports rst_n]
