[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cmb_dispatch_hazard_fml cmb_pkg.sv cmb_dispatch_pkg.sv cmb_dispatch_hazard.sv cmb_dispatch_hazard_fml.sv
prep -top cmb_dispatch_hazard_fml

[files]
rtl/cmb_pkg.sv
rtl/cmb_dispatch_pkg.sv
rtl/cmb_dispatch_hazard.sv
dv/formal/cmb_dispatch_hazard_fml.sv
