+incdir+models
models/fakeram7_64x256.sv
models/fakeram7_128x64.sv
models/fakeram7_256x256.sv
models/fakeram7_256x32.sv
