rtl/common/asap7/fakeregfile_128x64.sv
rtl/common/asap7/fakeram7_256x32.sv
rtl/common/asap7/fakeram7_256x256.sv
