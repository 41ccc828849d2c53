-f rtl/dispatch.f
rtl/chk/cmb_fifo_chk.sv
rtl/chk/cmb_dispatch_chk.sv
rtl/chk/cmb_dispatch_seq_chk.sv
rtl/chk/cmb_dispatch_hazard_chk.sv
rtl/chk/cmb_dispatch_dw_stream_chk.sv
dv/unit/dispatch/cmb_dispatch_dw_tb.sv
