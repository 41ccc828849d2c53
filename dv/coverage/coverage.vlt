`verilator_config

// Line and branch points are counted in the design files only, so the testbench, checkers,
// interfaces and macro models build without them. Covergroups are counted either way.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/if/*"
coverage_off -file "*rtl/sim/*"
