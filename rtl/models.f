rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeregfile_128x64.sv
