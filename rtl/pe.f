rtl/cmb_wstage_pe.sv
rtl/cmb_wstage.sv
rtl/cmb_pe.sv
rtl/cmb_acc_slice.sv
rtl/cmb_acc.sv
rtl/cmb_pe_array.sv
