// Macro hooks and macro simulation models, for the RAM tiling test
syn/models/fm_fakeregfile_model.sv
syn/models/fm_fakeram_model.sv
syn/models/fakeregfile_32x46.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeram7_64x21.sv
syn/models/fakeram7_256x32.sv
syn/models/fakeram7_2048x39.sv
syn/fm_ram_1r1w_macro.sv
syn/fm_ram_1p_macro.sv
