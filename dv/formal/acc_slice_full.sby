[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -G DEPTH=28 --top cmb_acc_slice_fml cmb_pkg.sv cmb_ram_1r1w.sv cmb_acc_slice.sv cmb_acc_slice_fml.sv
prep -top cmb_acc_slice_fml

[files]
rtl/cmb_pkg.sv
rtl/cmb_ram_1r1w.sv
rtl/cmb_acc_slice.sv
dv/formal/cmb_acc_slice_fml.sv
