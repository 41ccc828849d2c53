rtl/chk/cmb_acc_chk.sv
rtl/chk/cmb_cmdproc_chk.sv
rtl/chk/cmb_cmdproc_blocks_chk.sv
rtl/chk/cmb_cmdproc_merge_chk.sv
rtl/chk/cmb_cmdproc_regs_chk.sv
rtl/chk/cmb_dispatch_chk.sv
rtl/chk/cmb_dispatch_hazard_chk.sv
rtl/chk/cmb_dispatch_seq_chk.sv
rtl/chk/cmb_dma_chk.sv
rtl/chk/cmb_dma_eload_chk.sv
rtl/chk/cmb_dma_scatter_chk.sv
rtl/chk/cmb_dma_scatter_bank_chk.sv
rtl/chk/cmb_dma_store_chk.sv
rtl/chk/cmb_fifo_chk.sv
rtl/chk/cmb_fire_chk.sv
rtl/chk/cmb_fire_lane_chk.sv
rtl/chk/cmb_fire_gather_chk.sv
rtl/chk/cmb_fire_chunk_chk.sv
rtl/chk/cmb_fire_ring_chk.sv
rtl/chk/cmb_ingest_chk.sv
rtl/chk/cmb_ingest_buf_chk.sv
rtl/chk/cmb_merge_chk.sv
rtl/chk/cmb_merge_sum_chk.sv
rtl/chk/cmb_merge_stream_chk.sv
rtl/chk/cmb_pe_chk.sv
rtl/chk/cmb_rr_arb_chk.sv
rtl/chk/cmb_spad_chk.sv
rtl/chk/cmb_wstage_chk.sv
rtl/chk/cmb_dispatch_dw_stream_chk.sv
