[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang kc_pkg.sv kc_qr_pkg.sv kc_qr_seq_board.sv kc_qr_seq_board_formal.sv --top kc_qr_seq_board_formal
cover: read_slang kc_pkg.sv kc_qr_pkg.sv kc_qr_seq_board.sv kc_qr_seq_board_formal.sv --top kc_qr_seq_board_formal -G Invariants=0
prep -top kc_qr_seq_board_formal

[files]
../../rtl/kc_pkg.sv
../../rtl/kc_qr_pkg.sv
../../rtl/kc_assert.svh
../../rtl/kc_qr_seq_board.sv
kc_qr_seq_board_formal.sv
