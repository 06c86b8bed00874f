common/asap7_macros/fakeram7_128x64.sv
common/asap7_macros/fakeram7_2048x39.sv
common/asap7_macros/fakeram7_256x256.sv
common/asap7_macros/fakeram7_256x32.sv
common/asap7_macros/fakeram7_256x34.sv
common/asap7_macros/fakeram7_64x21.sv
common/asap7_macros/fakeram7_64x25.sv
common/asap7_macros/fakeram7_64x256.sv
common/asap7_macros/fakeram7_64x28.sv
common/asap7_macros/fakeregfile_128x64.sv
common/asap7_macros/fakeregfile_32x46.sv
common/asap7_macros/fakeregfile_64x64.sv
