rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/asap7/fakeram7_256x34.sv
rtl/lib/asap7/fakeram7_64x21.sv
rtl/lib/asap7/fakeram7_64x25.sv
rtl/lib/asap7/fakeram7_64x256.sv
rtl/lib/asap7/fakeram7_64x28.sv
rtl/lib/asap7/fakeregfile_128x64.sv
rtl/lib/asap7/fakeregfile_32x46.sv
rtl/lib/asap7/fakeregfile_64x64.sv
