rtl/cmb_rr_arb.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
rtl/cmb_dma_store_pkg.sv
rtl/cmb_dma_ptr_pkg.sv
rtl/cmb_dma_store_rd.sv
rtl/cmb_dma_store_asm.sv
rtl/cmb_dma_store_pack.sv
rtl/cmb_dma_store_ptr.sv
rtl/cmb_dma_store_wr.sv
rtl/cmb_dma_store.sv
rtl/cmb_dma_burst.sv
rtl/cmb_dma_rd.sv
rtl/cmb_dma_fetch.sv
rtl/cmb_dma_wload.sv
rtl/cmb_dma_ptr_span.sv
rtl/cmb_dma_ptr_prod.sv
rtl/cmb_dma_ptr_buffer.sv
rtl/cmb_dma_ptr.sv
rtl/cmb_dma_unpack.sv
rtl/cmb_dma_evtbuf.sv
rtl/cmb_dma_scatter_bank.sv
rtl/cmb_dma_scatter.sv
rtl/cmb_dma_eload.sv
rtl/cmb_dma_dense.sv
rtl/cmb_dma_dense_wr.sv
rtl/cmb_dma.sv
