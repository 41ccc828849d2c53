rtl/cmb_pkg.sv
rtl/if/cmb_ebank_if.sv
rtl/if/cmb_dense_if.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
rtl/cmb_ingest_buf.sv
rtl/cmb_ingest.sv
rtl/chk/cmb_fifo_chk.sv
rtl/chk/cmb_ingest_chk.sv
rtl/chk/cmb_ingest_buf_chk.sv
dv/unit/ingest/tb_ingest.sv
