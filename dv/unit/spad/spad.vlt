`verilator_config
// The package serves every unit, so this testbench leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cmb_pkg.sv"
