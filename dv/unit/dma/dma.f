-f dv/unit/dma/dma_rtl.f
rtl/cmb_ingest_buf.sv
rtl/cmb_ingest.sv
rtl/chk/cmb_ingest_chk.sv
rtl/chk/cmb_rr_arb_chk.sv
dv/tb/cmb_axi_checker.sv
dv/tb/cmb_axi_mem.sv
dv/unit/dma/tb_dma.sv
dv/unit/dma/tb_dma_pe2.sv
