[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G RUN_W=32 --top cmb_dma_burst_fml cmb_pkg.sv cmb_dma_burst.sv cmb_dma_burst_fml.sv
prep -top cmb_dma_burst_fml

[files]
rtl/cmb_pkg.sv
rtl/cmb_dma_burst.sv
dv/formal/cmb_dma_burst_fml.sv
