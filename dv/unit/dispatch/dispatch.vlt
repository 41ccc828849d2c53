`verilator_config
// The package serves every unit, so one unit's testbench leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cmb_pkg.sv"
// The models update their own variables with blocking assignments in clocked blocks.
lint_off -rule BLKSEQ -file "*dv/unit/dispatch/*"
// Model integers are wider than the fields they are packed into.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/dispatch/*"
