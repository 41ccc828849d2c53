[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top cmb_dma_store_wr_fml cmb_pkg.sv cmb_dma_store_pkg.sv cmb_ram_1r1w.sv cmb_fifo.sv cmb_dma_store_wr.sv cmb_dma_store_wr_fml.sv
prep -top cmb_dma_store_wr_fml

[files]
rtl/cmb_pkg.sv
rtl/cmb_dma_store_pkg.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
rtl/cmb_dma_store_wr.sv
dv/formal/cmb_dma_store_wr_fml.sv
