+define+ORI_MACRO_MODELS
dv/tech/ori_fakeram7_model.sv
dv/tech/ori_fakeregfile_model.sv
dv/tech/fakeram7_64x28.sv
dv/tech/fakeram7_128x64.sv
dv/tech/fakeram7_256x32.sv
dv/tech/fakeram7_2048x39.sv
dv/tech/fakeregfile_32x46.sv
dv/tech/fakeregfile_64x64.sv
dv/tech/fakeregfile_128x64.sv
