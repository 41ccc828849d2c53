rtl/cmb_pkg.sv
rtl/if/cmb_apb_if.sv
rtl/if/cmb_dma_ctl_if.sv
rtl/if/cmb_tile_if.sv
rtl/if/cmb_fire_if.sv
rtl/if/cmb_merge_if.sv
-f rtl/cmdproc.f
rtl/chk/cmb_cmdproc_chk.sv
rtl/chk/cmb_cmdproc_regs_chk.sv
dv/unit/cmdproc/cmdproc_dma_model.sv
dv/unit/cmdproc/cmdproc_disp_model.sv
dv/unit/cmdproc/cmdproc_fire_model.sv
dv/unit/cmdproc/cmdproc_merge_model.sv
dv/unit/cmdproc/tb_cmdproc.sv
