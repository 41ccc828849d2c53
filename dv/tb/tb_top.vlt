`verilator_config
// The package serves every unit, so the testbench leaves parts of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cmb_pkg.sv"
// The shared bus-functional models are behavioural code with their own style.
lint_off -file "*dv/tb/cmb_axi_mem.sv"
lint_off -file "*dv/tb/cmb_axi_checker.sv"
lint_off -file "*dv/tb/cmb_apb_bfm.sv"
// The bus monitor updates its scoreboard in place on the clock.
lint_off -rule BLKSEQ -file "*dv/tb/tb_top.sv"
// The coverage monitor keeps its bookkeeping the same way.
lint_off -rule BLKSEQ -file "*dv/tb/cmb_cov.sv"
// The checker reads only some fields of the dispatcher's job record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/cmb_dispatch_chk.sv" -match "*job_info*"
