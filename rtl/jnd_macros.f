// Behavioral models of the ASAP7 macros, for simulation and lint only
lib/sim/fakeram7_64x256.v
lib/sim/fakeram7_128x64.v
lib/sim/fakeram_256x64.v
lib/sim/fakeram7_2048x39.v
lib/sim/fakeregfile_64x64.v
lib/sim/fakeregfile_128x64.v
