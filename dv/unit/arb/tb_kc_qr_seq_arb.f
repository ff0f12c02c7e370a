../../../rtl/kc_pkg.sv
../../../rtl/kc_qr_pkg.sv
../../../rtl/kc_seq_arb.sv
tb_kc_qr_seq_arb.sv
