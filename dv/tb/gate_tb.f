-f rtl/sim.f
dv/tb/cmb_axi_checker.sv
dv/tb/cmb_axi_mem.sv
dv/tb/cmb_apb_bfm.sv
dv/tb/tb_top.sv
