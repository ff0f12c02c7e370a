# the virtual clock of the port delays takes the arrival of the clock at the registers,
# at every later step and corner, and write_sdc keeps it
align_virtual_clocks -follow
