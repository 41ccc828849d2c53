`verilator_config

// The register file ignores pprot and the byte offset of paddr, as the interface
// specification says.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cmb_apb_if.sv" -match "*pprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cmb_apb_if.sv" -match "*paddr*"

// The command processor counts fetched beats itself, so the last-beat flag is spare.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cmb_dma_ctl_if.sv" -match "*fetch_last*"

// A pointer entry's address bits 63:40 are zero in the format, and its address is 16-byte
// aligned, so the pointer unit takes only the bits it stores.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmb_dma_ptr_buffer.sv" -match "*beat_data*"

// Format constants of the package that only the testbench and the documents use.
lint_off -rule UNUSEDPARAM -file "*rtl/cmb_pkg.sv" -match "*WGT_BYTES*"
lint_off -rule UNUSEDPARAM -file "*rtl/cmb_pkg.sv" -match "*CMD_BYTES*"
lint_off -rule UNUSEDPARAM -file "*rtl/if/cmb_acc_rd_if.sv" -match "*RD_LATENCY*"
