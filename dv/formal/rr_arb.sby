[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cmb_rr_arb_fml cmb_rr_arb.sv cmb_rr_arb_fml.sv
prep -top cmb_rr_arb_fml

[files]
rtl/cmb_rr_arb.sv
dv/formal/cmb_rr_arb_fml.sv
