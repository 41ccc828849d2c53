rtl/cmb_pkg.sv
rtl/if/cmb_issue_if.sv
rtl/if/cmb_pe_if.sv
rtl/if/cmb_wrd_if.sv
rtl/if/cmb_acc_rd_if.sv
rtl/if/cmb_hazard_if.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
-f rtl/pe.f
rtl/chk/cmb_fifo_chk.sv
rtl/chk/cmb_wstage_chk.sv
rtl/chk/cmb_pe_chk.sv
rtl/chk/cmb_acc_chk.sv
dv/unit/acc/cmb_acc_tb.sv
dv/unit/acc/cmb_wstage_tb.sv
dv/unit/acc/cmb_stream_tb.sv
