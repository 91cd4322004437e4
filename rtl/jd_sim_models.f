rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram_256x64.sv
