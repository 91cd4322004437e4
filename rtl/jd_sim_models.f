rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram_256x64.sv
rtl/sim/fakeram_256x128.sv
rtl/sim/fakeram7_2048x39.sv
