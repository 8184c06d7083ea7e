// Simulation and elaboration models of the ASAP7 memory macros
ram/model/fakeram7_256x256.sv
ram/model/fakeram7_256x32.sv
ram/model/fakeregfile_64x64.sv
