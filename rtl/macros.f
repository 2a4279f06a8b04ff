// Simulation models of the ASAP7 SRAM macros, black boxes in synthesis
macros/fakeram7_128x64.sv
macros/fakeram7_256x32.sv
