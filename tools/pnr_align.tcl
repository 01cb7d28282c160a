# laypnr keeps the virtual clock of the port delays at the arrival of clk at
# the registers in every step after the floorplan.
align_virtual_clocks -follow
