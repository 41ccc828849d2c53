rtl/cmb_cmdproc_div.sv
rtl/cmb_cmdproc_check.sv
rtl/cmb_cmdproc_load.sv
rtl/cmb_cmdproc_seq.sv
rtl/cmb_cmdproc_blocks.sv
rtl/cmb_cmdproc_regs.sv
rtl/cmb_cmdproc_count.sv
rtl/cmb_cmdproc_ahead.sv
rtl/cmb_cmdproc.sv
