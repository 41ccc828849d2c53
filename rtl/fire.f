rtl/cmb_pkg.sv
rtl/if/cmb_fire_if.sv
rtl/if/cmb_wrd_if.sv
rtl/if/cmb_acc_rd_if.sv
rtl/if/cmb_hazard_if.sv
rtl/if/cmb_ebank_if.sv
rtl/if/cmb_seg_if.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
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
