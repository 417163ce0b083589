// Simulation models of the ASAP7 macros
sim/fakeram7_64x256.sv
sim/fakeram7_256x256.sv
sim/fakeregfile_64x64.sv
