// ASAP7 macro models, simulation only, written by make filelist
sim/fakeram7_128x64.v
sim/fakeram7_2048x39.v
sim/fakeram7_256x256.v
sim/fakeram7_256x32.v
sim/fakeram7_256x34.v
sim/fakeram7_64x21.v
sim/fakeram7_64x25.v
sim/fakeram7_64x256.v
sim/fakeram7_64x28.v
sim/fakeram_256x128.v
sim/fakeram_256x64.v
sim/fakeram_32x46.v
sim/fakeram_512x8.v
sim/fakeram_64x20.v
sim/fakeram_64x22.v
sim/fakeregfile_128x64.v
sim/fakeregfile_32x46.v
sim/fakeregfile_64x64.v
sim/rft_sim_regfile.v
sim/rft_sim_sram.v
