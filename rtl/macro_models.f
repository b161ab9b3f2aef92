rtl/macro_models/fakeram7_128x64.sv
rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_256x256.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_64x256.sv
rtl/macro_models/fakeram_256x128.sv
rtl/macro_models/fakeram_256x64.sv
rtl/macro_models/fakeregfile_128x64.sv
rtl/macro_models/fakeregfile_32x46.sv
rtl/macro_models/fakeregfile_64x64.sv
