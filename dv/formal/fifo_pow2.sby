[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G DEPTH=4 --top cmb_fifo_fml cmb_ram_1r1w.sv cmb_fifo.sv cmb_fifo_fml.sv
prep -top cmb_fifo_fml

[files]
rtl/cmb_ram_1r1w.sv
rtl/cmb_fifo.sv
dv/formal/cmb_fifo_fml.sv
