[options]
mode prove

[engines]
abc pdr

[script]
read_slang kc_pkg.sv kc_fifo.sv kc_seq_fifo2.sv kc_seq_fifo2_formal.sv --top kc_seq_fifo2_formal
prep -top kc_seq_fifo2_formal

[files]
../../rtl/kc_pkg.sv
../../rtl/kc_assert.svh
../../rtl/kc_fifo.sv
../../rtl/kc_seq_fifo2.sv
kc_seq_fifo2_formal.sv
