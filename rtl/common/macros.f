rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/ICGx1_ASAP7_75t_R.sv
