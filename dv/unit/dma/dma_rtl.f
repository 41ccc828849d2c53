rtl/cmb_pkg.sv
rtl/if/cmb_axi_if.sv
rtl/if/cmb_dma_ctl_if.sv
rtl/if/cmb_ebank_if.sv
rtl/if/cmb_wbank_if.sv
rtl/if/cmb_seg_if.sv
rtl/if/cmb_dense_if.sv
rtl/if/cmb_merge_if.sv
rtl/if/cmb_pebank_if.sv
-f rtl/dma.f
rtl/chk/cmb_fifo_chk.sv
rtl/chk/cmb_dma_chk.sv
rtl/chk/cmb_dma_eload_chk.sv
rtl/chk/cmb_dma_scatter_chk.sv
rtl/chk/cmb_dma_scatter_bank_chk.sv
