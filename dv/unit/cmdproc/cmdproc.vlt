`verilator_config
// The package serves every unit, so one unit's testbench leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cmb_pkg.sv"
// Linted alone, the unit leaves the other ends of its interfaces open, and it ignores PPROT.
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
// The merge sequencer model stands in under the sequencer's module name.
lint_off -rule DECLFILENAME -file "*dv/unit/cmdproc/cmdproc_merge_model.sv"
