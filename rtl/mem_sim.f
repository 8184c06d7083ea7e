// Simulation-only sources of the memory tile: macro models
ram/model/fakeregfile_64x64.sv
ram/model/fakeregfile_128x64.sv
