-v dv/macros/fakeram7_128x64.sv
-v dv/macros/fakeram7_2048x39.sv
-v dv/macros/fakeram7_256x256.sv
-v dv/macros/fakeram7_256x32.sv
-v dv/macros/fakeram7_256x34.sv
-v dv/macros/fakeram7_64x21.sv
-v dv/macros/fakeram7_64x25.sv
-v dv/macros/fakeram7_64x256.sv
-v dv/macros/fakeram7_64x28.sv
-v dv/macros/fakeregfile_128x64.sv
-v dv/macros/fakeregfile_32x46.sv
-v dv/macros/fakeregfile_64x64.sv
-v dv/macros/ugr_macro_1r1w_model.sv
-v dv/macros/ugr_macro_sp_model.sv
