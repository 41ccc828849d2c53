rtl/cmb_pkg.sv
rtl/if/cmb_ebank_if.sv
rtl/if/cmb_seg_if.sv
rtl/if/cmb_merge_if.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
rtl/cmb_merge_stream.sv
rtl/cmb_merge_core.sv
rtl/cmb_merge_scale.sv
rtl/cmb_merge_pack.sv
rtl/cmb_merge_sum.sv
rtl/cmb_merge.sv
rtl/chk/cmb_fifo_chk.sv
rtl/chk/cmb_merge_chk.sv
rtl/chk/cmb_merge_sum_chk.sv
rtl/chk/cmb_merge_stream_chk.sv
dv/unit/merge/tb_merge.sv
