rtl/cmb_pkg.sv
rtl/if/cmb_ebank_if.sv
rtl/if/cmb_wbank_if.sv
rtl/if/cmb_wrd_if.sv
rtl/if/cmb_pebank_if.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
-f rtl/spad.f
rtl/chk/cmb_spad_chk.sv
rtl/chk/cmb_fifo_chk.sv
rtl/chk/cmb_rr_arb_chk.sv
dv/unit/spad/tb_spad.sv
