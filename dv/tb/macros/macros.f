dv/tb/macros/cnk_fakeram_model.sv
dv/tb/macros/cnk_fakeregfile_model.sv
dv/tb/macros/fakeram7_128x64.sv
dv/tb/macros/fakeram7_2048x39.sv
dv/tb/macros/fakeram7_256x256.sv
dv/tb/macros/fakeram7_256x32.sv
dv/tb/macros/fakeram7_256x34.sv
dv/tb/macros/fakeram7_64x21.sv
dv/tb/macros/fakeram7_64x25.sv
dv/tb/macros/fakeram7_64x256.sv
dv/tb/macros/fakeram7_64x28.sv
dv/tb/macros/fakeregfile_128x64.sv
dv/tb/macros/fakeregfile_32x46.sv
dv/tb/macros/fakeregfile_64x64.sv
