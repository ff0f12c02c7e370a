[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang kc_pkg.sv kc_fifo.sv kc_fifo_formal.sv --top kc_fifo_formal -G Depth=4
depth3: read_slang kc_pkg.sv kc_fifo.sv kc_fifo_formal.sv --top kc_fifo_formal -G Depth=3
prep -top kc_fifo_formal

[files]
../../rtl/kc_pkg.sv
../../rtl/kc_assert.svh
../../rtl/kc_fifo.sv
kc_fifo_formal.sv
