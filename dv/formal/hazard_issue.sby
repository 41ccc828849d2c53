[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cmb_dispatch_issue_fml cmb_pkg.sv cmb_dispatch_pkg.sv cmb_ram_1r1w.sv cmb_fifo.sv cmb_dispatch_hazard.sv cmb_dispatch_conv.sv cmb_dispatch_fc.sv cmb_dispatch_pw.sv cmb_dispatch_dw_place.sv cmb_dispatch_dw_stream.sv cmb_dispatch_dw.sv cmb_dispatch_issue_fml.sv
prep -top cmb_dispatch_issue_fml

[files]
rtl/cmb_pkg.sv
rtl/cmb_dispatch_pkg.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
rtl/cmb_dispatch_hazard.sv
rtl/cmb_dispatch_conv.sv
rtl/cmb_dispatch_fc.sv
rtl/cmb_dispatch_pw.sv
rtl/cmb_dispatch_dw_place.sv
rtl/cmb_dispatch_dw_stream.sv
rtl/cmb_dispatch_dw.sv
dv/formal/cmb_dispatch_issue_fml.sv
