+define+CD_SYNTH_MACROS
cd_ram_1r1w_tiles.v
models/cd_regfile_model.v
models/fakeregfile_32x46.v
models/fakeregfile_64x64.v
models/fakeregfile_128x64.v
