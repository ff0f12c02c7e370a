[tasks]
bmc
cover
prove
prove_d4
prove_d2
prove_d1

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 13
prove: mode prove
prove: depth 3
prove_d4: mode prove
prove_d4: depth 3
prove_d2: mode prove
prove_d2: depth 3
prove_d1: mode prove
prove_d1: depth 3

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang kc_pkg.sv kc_seq_pkg.sv kc_fifo.sv kc_seq_fifo2.sv kc_seq_arb.sv kc_seq_capture.sv kc_seq_pass.sv kc_seq_scale.sv kc_seq_check.sv kc_seq.sv kc_seq_formal.sv --top kc_seq_formal
cover: read_slang kc_pkg.sv kc_seq_pkg.sv kc_fifo.sv kc_seq_fifo2.sv kc_seq_arb.sv kc_seq_capture.sv kc_seq_pass.sv kc_seq_scale.sv kc_seq_check.sv kc_seq.sv kc_seq_formal.sv --top kc_seq_formal
prove: read_slang kc_pkg.sv kc_seq_pkg.sv kc_fifo.sv kc_seq_fifo2.sv kc_seq_arb.sv kc_seq_capture.sv kc_seq_pass.sv kc_seq_scale.sv kc_seq_check.sv kc_seq.sv kc_seq_formal.sv --top kc_seq_formal --unroll-limit 20000 -G Invariants=1 -G ActiveSlots=8 -G MaxJobOrder=16
prove_d4: read_slang kc_pkg.sv kc_seq_pkg.sv kc_fifo.sv kc_seq_fifo2.sv kc_seq_arb.sv kc_seq_capture.sv kc_seq_pass.sv kc_seq_scale.sv kc_seq_check.sv kc_seq.sv kc_seq_formal.sv --top kc_seq_formal --unroll-limit 20000 -G Invariants=1 -G ActiveSlots=4 -G MaxJobOrder=16 -G NumDotUnits=4
prove_d2: read_slang kc_pkg.sv kc_seq_pkg.sv kc_fifo.sv kc_seq_fifo2.sv kc_seq_arb.sv kc_seq_capture.sv kc_seq_pass.sv kc_seq_scale.sv kc_seq_check.sv kc_seq.sv kc_seq_formal.sv --top kc_seq_formal --unroll-limit 20000 -G Invariants=1 -G ActiveSlots=4 -G MaxJobOrder=16 -G NumDotUnits=2
prove_d1: read_slang kc_pkg.sv kc_seq_pkg.sv kc_fifo.sv kc_seq_fifo2.sv kc_seq_arb.sv kc_seq_capture.sv kc_seq_pass.sv kc_seq_scale.sv kc_seq_check.sv kc_seq.sv kc_seq_formal.sv --top kc_seq_formal --unroll-limit 20000 -G Invariants=1 -G ActiveSlots=4 -G MaxJobOrder=16 -G NumDotUnits=1
prep -top kc_seq_formal

[files]
../../rtl/kc_pkg.sv
../../rtl/kc_seq_pkg.sv
../../rtl/kc_assert.svh
../../rtl/kc_fifo.sv
../../rtl/kc_seq_fifo2.sv
../../rtl/kc_seq_arb.sv
../../rtl/kc_seq_capture.sv
../../rtl/kc_seq_pass.sv
../../rtl/kc_seq_scale.sv
../../rtl/kc_seq_check.sv
../../rtl/kc_seq.sv
kc_seq_formal.sv
