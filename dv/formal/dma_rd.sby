[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top cmb_dma_rd_fml cmb_pkg.sv cmb_rr_arb.sv cmb_ram_1r1w.sv cmb_fifo.sv cmb_dma_rd.sv cmb_dma_rd_fml.sv
prep -top cmb_dma_rd_fml

[files]
rtl/cmb_pkg.sv
rtl/cmb_rr_arb.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
rtl/cmb_dma_rd.sv
dv/formal/cmb_dma_rd_fml.sv
