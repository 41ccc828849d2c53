`verilator_config
// The package serves every unit, so one unit alone leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cmb_pkg.sv"
// With the unit linted alone its interface ports are open at the top.
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNUSEDPARAM -file "*rtl/if/*"
// Interface members share their names with the unit ports that carry them.
lint_off -rule VARHIDDEN -file "*rtl/if/*"
// Testbench models keep their own bookkeeping in blocking variables of clocked processes.
lint_off -rule BLKSEQ -file "*dv/unit/fire/*"
// Testbench functions take int arguments and use as many bits as the design's fields hold.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/fire/*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/fire/*"
// The package holds its class of expected storage tiles.
lint_off -rule DECLFILENAME -file "*dv/unit/fire/fire_tb_pkg.sv"
