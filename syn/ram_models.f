syn/models/fakeram7_128x64.sv
syn/models/fakeram7_2048x39.sv
syn/models/fakeram7_256x34.sv
syn/models/fakeram_256x128.sv
syn/models/fakeram_256x64.sv
syn/models/fakeram_64x22.sv
