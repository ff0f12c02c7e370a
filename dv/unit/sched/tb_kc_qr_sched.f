../../../rtl/kc_pkg.sv
../../../rtl/kc_qr_pkg.sv
../../../rtl/kc_fifo.sv
../../../rtl/kc_qr_sched_rr.sv
../../../rtl/kc_qr_sched_drr.sv
../../../rtl/kc_qr_sched_rec.sv
../../../rtl/kc_qr_sched.sv
tb_kc_qr_sched.sv
