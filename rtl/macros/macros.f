fakeregfile_128x64.sv
fakeram7_256x32.sv
