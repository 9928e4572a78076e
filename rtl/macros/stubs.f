rtl/macros/stubs/fakeregfile_32x46.sv
rtl/macros/stubs/fakeregfile_64x64.sv
rtl/macros/stubs/fakeregfile_128x64.sv
rtl/macros/stubs/fakeram_32x46.sv
rtl/macros/stubs/fakeram7_128x64.sv
rtl/macros/stubs/fakeram7_256x32.sv
rtl/macros/stubs/fakeram7_256x256.sv
rtl/macros/stubs/fakeram7_2048x39.sv
