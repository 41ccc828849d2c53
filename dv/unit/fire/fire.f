-f rtl/fire.f
rtl/chk/cmb_fifo_chk.sv
rtl/chk/cmb_fire_lane_chk.sv
rtl/chk/cmb_fire_gather_chk.sv
rtl/chk/cmb_fire_chunk_chk.sv
rtl/chk/cmb_fire_ring_chk.sv
rtl/chk/cmb_fire_chk.sv
dv/unit/fire/fire_tb_pkg.sv
dv/unit/fire/fire_acc_model.sv
dv/unit/fire/fire_wbank_model.sv
dv/unit/fire/fire_ring_model.sv
dv/unit/fire/fire_store_model.sv
dv/unit/fire/tb_fire.sv
