// Simulation models of the fakeram macros
fakeram7_2048x39.sv
fakeram7_256x32.sv
fakeram7_256x34.sv
