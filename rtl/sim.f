rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
