sim/sy_fakeram_model.sv
sim/fakeram_256x128.sv
sim/fakeram_256x64.sv
sim/fakeram7_2048x39.sv
sim/fakeram7_256x32.sv
