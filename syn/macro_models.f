syn/models/fakeram7_128x64.sv
syn/models/fakeram7_2048x39.sv
syn/models/fakeram7_256x256.sv
syn/models/fakeram7_256x32.sv
syn/models/fakeram7_64x256.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_32x46.sv
syn/models/fakeregfile_64x64.sv
rtl/common/kv_macro_sp.sv
rtl/common/kv_macro_1r1w.sv
