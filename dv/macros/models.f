dv/macros/emb_sram_1p_model.v
dv/macros/emb_regfile_model.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram_256x128.v
dv/macros/fakeram_256x64.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_32x46.v
