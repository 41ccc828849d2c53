rtl/cmb_pkg.sv
rtl/if/cmb_tile_if.sv
rtl/if/cmb_ebank_if.sv
rtl/if/cmb_issue_if.sv
rtl/if/cmb_hazard_if.sv
rtl/if/cmb_pebank_if.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
rtl/cmb_dispatch_pkg.sv
rtl/cmb_dispatch_fetch.sv
rtl/cmb_dispatch_seq.sv
rtl/cmb_dispatch_conv.sv
rtl/cmb_dispatch_fc.sv
rtl/cmb_dispatch_pw.sv
rtl/cmb_dispatch_hazard.sv
rtl/cmb_dispatch_dw_place.sv
rtl/cmb_dispatch_dw_stream.sv
rtl/cmb_dispatch_dw.sv
rtl/cmb_dispatch.sv
