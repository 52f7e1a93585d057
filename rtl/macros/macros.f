nhn_macro_ram_model.sv
nhn_macro_rf_model.sv
fakeram7_256x256.sv
fakeram7_64x256.sv
fakeram7_2048x39.sv
fakeram7_128x64.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
