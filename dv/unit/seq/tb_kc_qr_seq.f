../../../rtl/kc_pkg.sv
../../../rtl/kc_qr_pkg.sv
../../../rtl/kc_seq_arb.sv
../../../rtl/kc_qr_seq_board.sv
../../../rtl/kc_qr_seq_slot.sv
../../../rtl/kc_qr_pipe.sv
../../../rtl/kc_qr_seq_order.sv
../../../rtl/kc_qr_seq.sv
tb_kc_qr_seq.sv
