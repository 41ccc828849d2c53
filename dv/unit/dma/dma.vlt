`verilator_config
// The package and the interfaces serve every unit, so one unit leaves parts of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cmb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"
// Interface members share their names with the unit ports that carry them.
lint_off -rule VARHIDDEN -file "*rtl/if/*"
// The shared memory model and its protocol checker are behavioural code with their own style.
lint_off -file "*dv/tb/cmb_axi_mem.sv"
lint_off -file "*dv/tb/cmb_axi_checker.sv"
// The testbench monitors update their scoreboards in place on the clock.
lint_off -rule BLKSEQ -file "*dv/unit/dma/tb_dma.sv"
// The shared FIFO checker takes the whole handshake, some of which it does not assert on.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/cmb_fifo_chk.sv"
