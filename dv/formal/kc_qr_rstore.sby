[tasks]
rows
exponent
outcome
cover

[options]
rows: mode prove
rows: depth 2
exponent: mode prove
exponent: depth 2
outcome: mode prove
outcome: depth 2
cover: mode cover
cover: depth 48

[engines]
smtbmc bitwuzla

[script]
rows: read_slang kc_pkg.sv kc_qr_pkg.sv kc_qr_pipe.sv kc_ram_1r1w.sv kc_qr_rstore.sv kc_qr_rstore_formal.sv --top kc_qr_rstore_formal
exponent: read_slang kc_pkg.sv kc_qr_pkg.sv kc_qr_pipe.sv kc_ram_1r1w.sv kc_qr_rstore.sv kc_qr_rstore_formal.sv --top kc_qr_rstore_formal -G Exponent=1
outcome: read_slang kc_pkg.sv kc_qr_pkg.sv kc_qr_pipe.sv kc_ram_1r1w.sv kc_qr_rstore.sv kc_qr_rstore_exp_check.sv kc_qr_rstore_formal.sv --top kc_qr_rstore_formal -G Exponent=1 -G Result=1
cover: read_slang kc_pkg.sv kc_qr_pkg.sv kc_qr_pipe.sv kc_ram_1r1w.sv kc_qr_rstore.sv kc_qr_rstore_formal.sv --top kc_qr_rstore_formal -G Invariants=0 -G Exponent=1
prep -top kc_qr_rstore_formal

[files]
../../rtl/kc_pkg.sv
../../rtl/kc_qr_pkg.sv
../../rtl/kc_assert.svh
../../rtl/kc_qr_pipe.sv
../../rtl/kc_ram_1r1w.sv
../../rtl/kc_qr_rstore.sv
kc_qr_rstore_exp_check.sv
kc_qr_rstore_formal.sv
