dv/macros/aoh_regfile_model.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeregfile_64x64.sv
