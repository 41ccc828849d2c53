`verilator_config
// The package and the interfaces serve every unit, so a unit test leaves parts of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cmb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"
