-f dv/unit/store/store_rtl.f
rtl/chk/cmb_fifo_chk.sv
rtl/chk/cmb_dma_store_chk.sv
dv/tb/cmb_axi_checker.sv
dv/tb/cmb_axi_mem.sv
dv/unit/store/tb_store.sv
