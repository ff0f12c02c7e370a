[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 58

[engines]
smtbmc bitwuzla

[script]
prove: read_slang kc_pkg.sv kc_qr_pkg.sv kc_qr_pipe.sv kc_qr_back_step.sv kc_qr_back.sv kc_qr_back_formal.sv --top kc_qr_back_formal
cover: read_slang kc_pkg.sv kc_qr_pkg.sv kc_qr_pipe.sv kc_qr_back_step.sv kc_qr_back.sv kc_qr_back_formal.sv --top kc_qr_back_formal -G Invariants=0
prep -top kc_qr_back_formal
cutpoint w:dut.u_step.x_out_q w:dut.u_step.x_sat_q

[files]
../../rtl/kc_pkg.sv
../../rtl/kc_qr_pkg.sv
../../rtl/kc_assert.svh
../../rtl/kc_qr_pipe.sv
../../rtl/kc_qr_back_step.sv
../../rtl/kc_qr_back.sv
kc_qr_back_formal.sv
