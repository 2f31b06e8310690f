rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/ICGx1_ASAP7_75t_R.sv
