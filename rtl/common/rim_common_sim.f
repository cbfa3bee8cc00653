rtl/common/models/fakeregfile_128x64.sv
rtl/common/models/fakeregfile_64x64.sv
rtl/common/models/fakeregfile_32x46.sv
