dv/gate/bnl_macro_sp_model.sv
dv/gate/fakeram7_128x64.sv
dv/gate/fakeram7_2048x39.sv
dv/gate/fakeram7_256x256.sv
dv/gate/fakeram7_256x32.sv
dv/gate/fakeram7_64x256.sv
dv/gate/fakeregfile_128x64.sv
