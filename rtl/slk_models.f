rtl/models/fakeram7_256x32.sv
rtl/models/fakeregfile_128x64.sv
