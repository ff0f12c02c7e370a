[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang kc_ram_1r1w.sv kc_ram_1r1w_formal.sv --top kc_ram_1r1w_formal
prep -top kc_ram_1r1w_formal

[files]
../../rtl/kc_assert.svh
../../rtl/kc_ram_1r1w.sv
kc_ram_1r1w_formal.sv
