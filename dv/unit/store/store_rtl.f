rtl/cmb_pkg.sv
rtl/if/cmb_seg_if.sv
rtl/if/cmb_ebank_if.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
rtl/cmb_dma_store_pkg.sv
rtl/cmb_dma_store_rd.sv
rtl/cmb_dma_store_pack.sv
rtl/cmb_dma_store_asm.sv
rtl/cmb_dma_store_ptr.sv
rtl/cmb_dma_store_wr.sv
rtl/cmb_dma_store.sv
