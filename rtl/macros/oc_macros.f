fakeram7_256x32.sv
fakeram7_256x256.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
