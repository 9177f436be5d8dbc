dv/macros/bat_macro_sp_model.sv
dv/macros/bat_macro_rf_model.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeram7_64x25.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_64x28.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
