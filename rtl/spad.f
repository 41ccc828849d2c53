rtl/cmb_rr_arb.sv
rtl/cmb_sram_sp.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
rtl/cmb_spad_ebank.sv
rtl/cmb_spad_wbank.sv
rtl/cmb_spad.sv
