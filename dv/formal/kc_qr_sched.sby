[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
prove: read_slang kc_pkg.sv kc_qr_pkg.sv kc_fifo.sv kc_qr_sched_rr.sv kc_qr_sched_drr.sv kc_qr_sched_rec.sv kc_qr_sched.sv kc_qr_sched_formal.sv --top kc_qr_sched_formal
cover: read_slang kc_pkg.sv kc_qr_pkg.sv kc_fifo.sv kc_qr_sched_rr.sv kc_qr_sched_drr.sv kc_qr_sched_rec.sv kc_qr_sched.sv kc_qr_sched_formal.sv --top kc_qr_sched_formal -G Invariants=0
prep -top kc_qr_sched_formal

[files]
kc_pkg.sv ${FORMAL_QR_SMALL_PKG}
kc_qr_pkg.sv ${FORMAL_QR_SMALL_QR_PKG}
../../rtl/kc_assert.svh
../../rtl/kc_fifo.sv
../../rtl/kc_qr_sched_rr.sv
../../rtl/kc_qr_sched_drr.sv
../../rtl/kc_qr_sched_rec.sv
../../rtl/kc_qr_sched.sv
kc_qr_sched_formal.sv
