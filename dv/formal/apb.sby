[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cmb_cmdproc_regs_fml cmb_pkg.sv cmb_apb_if.sv cmb_cmdproc_regs.sv cmb_cmdproc_regs_fml.sv
prep -top cmb_cmdproc_regs_fml

[files]
rtl/cmb_pkg.sv
rtl/if/cmb_apb_if.sv
rtl/cmb_cmdproc_regs.sv
dv/formal/cmb_cmdproc_regs_fml.sv
