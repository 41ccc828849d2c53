`verilator_config
// The package serves every unit, so one unit alone leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cmb_pkg.sv"
// The store linted alone has the far side of its interfaces open.
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
// The seg interface holds a member named like the store's port.
lint_off -rule VARHIDDEN -file "*rtl/if/cmb_seg_if.sv"
// The shared bus models keep queues with blocking assignments in clocked processes, and the
// protocol checker leaves its expected-violation switch to the tests that use it.
lint_off -rule BLKSEQ -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNDRIVEN -file "*dv/tb/cmb_axi_checker.sv"
