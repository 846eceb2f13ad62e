dv/models/amu_model_fakeram.v
dv/models/amu_model_fakeregfile.v
dv/models/fakeram7_128x64.v
dv/models/fakeram7_256x32.v
dv/models/fakeram7_64x256.v
dv/models/fakeram7_256x256.v
dv/models/fakeram7_2048x39.v
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_128x64.v
