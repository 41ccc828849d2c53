[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -G DW=1 --top cmb_dispatch_issue_fml cmb_pkg.sv cmb_dispatch_pkg.sv cmb_ram_1r1w.sv cmb_fifo.sv cmb_dispatch_hazard.sv cmb_dispatch_conv.sv cmb_dispatch_fc.sv cmb_dispatch_pw.sv cmb_dispatch_dw_place.sv cmb_dispatch_dw_stream.sv cmb_dispatch_dw.sv cmb_dispatch_issue_fml.sv
prep -top cmb_dispatch_issue_fml
cutpoint w:*u_stream.word_data w:*u_stream.held_data_q w:*u_stream.word_valid w:*u_stream.run_end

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
