rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
