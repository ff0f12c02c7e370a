# port delays on the virtual clock follow the arrival of clk_i at the registers, at
# every later step and corner; write_sdc keeps the values
align_virtual_clocks -follow
