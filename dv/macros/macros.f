dv/macros/rk_fakeram_model.v
dv/macros/rk_fakeregfile_model.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram_256x128.v
dv/macros/fakeram_256x64.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_32x46.v
