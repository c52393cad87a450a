rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x256.sv
