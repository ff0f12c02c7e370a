[tasks]
prove
prove_qr

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
prove: read_slang kc_pkg.sv kc_seq_arb.sv kc_seq_arb_formal.sv --top kc_seq_arb_formal --unroll-limit 20000
prove_qr: read_slang kc_pkg.sv kc_seq_arb.sv kc_seq_arb_formal.sv --top kc_seq_arb_formal --unroll-limit 20000 -G LoneFirst=1 -G OldestInClient=1 -G AgeLimit=64 -G ChargeAll=1
prep -top kc_seq_arb_formal

[files]
../../rtl/kc_pkg.sv
../../rtl/kc_assert.svh
../../rtl/kc_seq_arb.sv
kc_seq_arb_formal.sv
