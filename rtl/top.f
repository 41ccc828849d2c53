rtl/cmb_pkg.sv
rtl/cmb_dispatch_pkg.sv
rtl/cmb_dma_store_pkg.sv
rtl/cmb_dma_ptr_pkg.sv
rtl/if/cmb_axi_if.sv
rtl/if/cmb_apb_if.sv
rtl/if/cmb_dma_ctl_if.sv
rtl/if/cmb_ebank_if.sv
rtl/if/cmb_wbank_if.sv
rtl/if/cmb_wrd_if.sv
rtl/if/cmb_issue_if.sv
rtl/if/cmb_pe_if.sv
rtl/if/cmb_acc_rd_if.sv
rtl/if/cmb_hazard_if.sv
rtl/if/cmb_tile_if.sv
rtl/if/cmb_pebank_if.sv
rtl/if/cmb_fire_if.sv
rtl/if/cmb_seg_if.sv
rtl/if/cmb_merge_if.sv
rtl/if/cmb_dense_if.sv
rtl/cmb_rr_arb.sv
rtl/cmb_sram_sp.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
rtl/cmb_spad_ebank.sv
rtl/cmb_spad_wbank.sv
rtl/cmb_spad.sv
rtl/cmb_cmdproc_div.sv
rtl/cmb_cmdproc_check.sv
rtl/cmb_cmdproc_load.sv
rtl/cmb_cmdproc_seq.sv
rtl/cmb_cmdproc_blocks.sv
rtl/cmb_cmdproc_regs.sv
rtl/cmb_cmdproc_count.sv
rtl/cmb_cmdproc_ahead.sv
rtl/cmb_cmdproc_merge.sv
rtl/cmb_cmdproc.sv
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
rtl/cmb_wstage_pe.sv
rtl/cmb_wstage.sv
rtl/cmb_pe.sv
rtl/cmb_acc_slice.sv
rtl/cmb_acc.sv
rtl/cmb_pe_array.sv
rtl/cmb_fire_requant.sv
rtl/cmb_fire_setup.sv
rtl/cmb_fire_lane.sv
rtl/cmb_fire_sweep.sv
rtl/cmb_fire_gather.sv
rtl/cmb_fire_chunk.sv
rtl/cmb_fire_merge.sv
rtl/cmb_fire_ring.sv
rtl/cmb_fire_result.sv
rtl/cmb_fire.sv
rtl/cmb_ingest_buf.sv
rtl/cmb_ingest.sv
rtl/cmb_merge_stream.sv
rtl/cmb_merge_core.sv
rtl/cmb_merge_scale.sv
rtl/cmb_merge_pack.sv
rtl/cmb_merge_sum.sv
rtl/cmb_merge.sv
rtl/cmb_seg_mux.sv
rtl/cmb_top.sv
